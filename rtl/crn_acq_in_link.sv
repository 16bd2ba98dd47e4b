module crn_acq_in_link #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    localparam int unsigned EventClasses = 3,
    localparam int unsigned PacedClasses = 4,
    localparam int unsigned LinkCountBits = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                             link_valid_i,
    input  logic                     [crn_pkg::DataBits-1:0] link_data_i,
    input  crn_pkg::crn_acq_side_t                           link_side_i,
    output crn_pkg::crn_acq_credit_t                         link_credit_o,

    output logic                  resp_valid_o,
    output crn_pkg::crn_ctl_msg_t resp_msg_o,
    input  logic                  resp_ready_i,

    output logic                  [EventClasses-1:0] event_valid_o,
    output crn_pkg::crn_ctl_msg_t [EventClasses-1:0] event_msg_o,
    input  logic                  [EventClasses-1:0] event_ready_i,

    output logic [PacedClasses-1:0] pace_req_o,
    input  logic [PacedClasses-1:0] pace_grant_i,

    output logic                           bulk_valid_o,
    output logic [  crn_pkg::DataBits-1:0] bulk_data_o,
    output logic                           bulk_mark_o,
    output logic [crn_pkg::TrigIdBits-1:0] bulk_trig_id_o,
    input  logic                           bulk_ready_i,

    output logic                           bar_due_o,
    output logic                           bar_stop_o,
    output logic [crn_pkg::MsgTagBits-1:0] bar_tag_o,
    input  logic                           bar_pop_i,
    input  logic                           bar_free_i,

    output crn_pkg::crn_acq_stat_t stat_o,

    input  logic fence_i,
    input  logic clear_i,
    output logic contain_due_o,
    input  logic contain_pop_i
);

  import crn_pkg::*;

  localparam int unsigned BulkCountBits = $clog2(Cfg.bulk_credits + 1);
  localparam int unsigned RespCountBits = $clog2(Cfg.resp_credits + 1);
  localparam int unsigned BarrierCountBits = $clog2(Cfg.barrier_credits + 1);
  localparam int unsigned EventCountBits = $clog2(Cfg.event_credits + 1);
  localparam int unsigned PacedCountBits = $clog2(
      ((Cfg.barrier_credits > Cfg.event_credits) ? Cfg.barrier_credits : Cfg.event_credits) + 1
  );
  localparam int unsigned PacketCountBits = $clog2(SegmentBeats + 1);
  localparam int unsigned BulkSideBits = 1 + TrigIdBits;
  localparam int unsigned BarEntryBits = MsgBits + LinkCountBits;

  localparam logic [BulkCountBits-1:0] BulkCredits = BulkCountBits'(Cfg.bulk_credits);
  localparam logic [PacketCountBits-1:0] PacketMax = PacketCountBits'(SegmentBeats);

  // paced class index: 0 barrier, 1 event host, 2 event pe0, 3 event pe1
  localparam int unsigned PacedBarrier = 0;

  typedef struct packed {
    crn_ctl_msg_t msg;
    logic [LinkCountBits-1:0] captured;
  } bar_entry_t;

  function automatic logic [PacedCountBits-1:0] paced_depth(int unsigned index);
    paced_depth = (index == PacedBarrier) ? PacedCountBits'(Cfg.barrier_credits) :
        PacedCountBits'(Cfg.event_credits);
  endfunction

  // input register
  logic in_valid_q;
  logic [DataBits-1:0] in_data_q;
  crn_acq_side_t in_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_side_q  <= '0;
    end else if (clear_i) begin
      in_valid_q <= 1'b0;
      in_side_q  <= '0;
    end else begin
      in_valid_q <= link_valid_i && !fence_i;
      in_side_q  <= link_side_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_valid_i) begin
      in_data_q <= link_data_i;
    end
  end

  // credits advertised from the first cycle after reset
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // flit checks
  crn_ctl_msg_t in_msg;
  crn_opcode_e in_opcode;
  logic in_ctl;
  logic in_bulk;
  logic class_known;
  logic ctl_shape_bad;
  logic opcode_bad;
  logic ctl_bad;
  logic bulk_bad;
  logic packet_open_q;
  logic [PacketCountBits-1:0] packet_beats_q;

  assign in_msg = crn_ctl_msg_t'(in_data_q[MsgBits-1:0]);
  assign in_opcode = in_msg.opcode;
  assign in_ctl = in_valid_q && in_side_q.ctl;
  assign in_bulk = in_valid_q && !in_side_q.ctl;
  assign class_known = (in_side_q.cls <= ClsEventPe1);
  assign ctl_shape_bad = !class_known || !in_side_q.first || !in_side_q.last || in_side_q.mark;

  always_comb begin
    unique case (in_side_q.cls)
      ClsResp: opcode_bad = (in_opcode != OpRegReadResp) && (in_opcode != OpRegWriteResp);
      ClsBarrier: opcode_bad = (in_opcode != OpStop) && (in_opcode != OpFlush);
      default: opcode_bad = (in_opcode != OpEvent);
    endcase
  end

  assign ctl_bad = ctl_shape_bad || opcode_bad;
  assign bulk_bad = (in_side_q.cls != ClsResp) ||
      (in_side_q.first && packet_open_q) || (!in_side_q.first && !packet_open_q) ||
      (!in_side_q.first && (packet_beats_q == PacketMax));

  // module-held credits
  logic [BulkCountBits-1:0] bulk_held_q;
  logic [PacedCountBits-1:0] paced_held_q[PacedClasses];
  logic [PacedClasses-1:0] paced_hit;
  logic [PacedClasses-1:0] paced_has_credit;
  logic bulk_has_credit;

  assign bulk_has_credit = (bulk_held_q != '0);

  always_comb begin
    for (int unsigned index = 0; index < PacedClasses; index++) begin
      paced_hit[index] = in_ctl && (in_side_q.cls == 3'(index + 1));
      paced_has_credit[index] = (paced_held_q[index] != '0);
    end
  end

  // push and return decisions
  logic bulk_push;
  logic bulk_return;
  logic bulk_used;
  logic resp_push;
  logic [PacedClasses-1:0] paced_push;
  logic [PacedClasses-1:0] paced_return;
  logic [PacedClasses-1:0] paced_used;

  assign bulk_used   = in_bulk && bulk_has_credit;
  assign bulk_push   = bulk_used && !bulk_bad;
  assign bulk_return = bulk_used && bulk_bad;

  always_comb begin
    for (int unsigned index = 0; index < PacedClasses; index++) begin
      paced_used[index]   = paced_hit[index] && paced_has_credit[index];
      paced_push[index]   = paced_used[index] && !ctl_bad;
      paced_return[index] = paced_used[index] && ctl_bad;
    end
  end

  // packet framing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_open_q  <= 1'b0;
      packet_beats_q <= '0;
    end else if (clear_i) begin
      packet_open_q  <= 1'b0;
      packet_beats_q <= '0;
    end else if (bulk_push) begin
      packet_open_q  <= !in_side_q.last;
      packet_beats_q <= in_side_q.first ? PacketCountBits'(1) : packet_beats_q + 1'b1;
    end
  end

  // bulk lane fifo, data and sideband kept apart to stay within one flop array
  logic bulk_data_ready;
  logic bulk_side_ready;
  logic bulk_side_valid;
  logic [BulkSideBits-1:0] bulk_side;
  logic [BulkCountBits-1:0] bulk_count;
  logic [BulkCountBits-1:0] bulk_side_count;
  logic bulk_pop;
  logic [LinkCountBits-1:0] received_q;
  logic [LinkCountBits-1:0] delivered_q;

  crn_fifo #(
      .Width(DataBits),
      .Depth(Cfg.bulk_credits),
      .Ram  (1'b0)
  ) u_bulk_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(bulk_push),
      .push_ready_o(bulk_data_ready),
      .push_data_i (in_data_q),
      .pop_valid_o (bulk_valid_o),
      .pop_ready_i (bulk_ready_i),
      .pop_data_o  (bulk_data_o),
      .count_o     (bulk_count)
  );

  crn_fifo #(
      .Width(BulkSideBits),
      .Depth(Cfg.bulk_credits),
      .Ram  (1'b0)
  ) u_bulk_side (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(bulk_push),
      .push_ready_o(bulk_side_ready),
      .push_data_i ({in_side_q.mark, in_side_q.trig_id}),
      .pop_valid_o (bulk_side_valid),
      .pop_ready_i (bulk_ready_i),
      .pop_data_o  (bulk_side),
      .count_o     (bulk_side_count)
  );

  assign {bulk_mark_o, bulk_trig_id_o} = bulk_side;
  assign bulk_pop = bulk_valid_o && bulk_ready_i;

  // link order of barriers against bulk beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      received_q  <= '0;
      delivered_q <= '0;
    end else if (clear_i) begin
      received_q  <= '0;
      delivered_q <= '0;
    end else begin
      if (bulk_push) begin
        received_q <= received_q + 1'b1;
      end
      if (bulk_pop) begin
        delivered_q <= delivered_q + 1'b1;
      end
    end
  end

  // response class, credited with each request
  logic resp_ready;
  logic resp_stored;
  logic [RespCountBits-1:0] resp_count;

  assign resp_push = in_ctl && class_known && (in_side_q.cls == ClsResp) && !ctl_bad && resp_ready;

  crn_fifo #(
      .Width(MsgBits),
      .Depth(Cfg.resp_credits),
      .Ram  (1'b0)
  ) u_resp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(resp_push),
      .push_ready_o(resp_ready),
      .push_data_i (in_msg),
      .pop_valid_o (resp_stored),
      .pop_ready_i (resp_ready_i && !fence_i),
      .pop_data_o  (resp_msg_o),
      .count_o     (resp_count)
  );

  // barrier class
  logic bar_ready;
  logic bar_valid;
  logic [BarrierCountBits-1:0] bar_count;
  bar_entry_t bar_push_entry;
  bar_entry_t bar_head;

  assign bar_push_entry.msg = in_msg;
  assign bar_push_entry.captured = received_q;

  crn_fifo #(
      .Width(BarEntryBits),
      .Depth(Cfg.barrier_credits),
      .Ram  (1'b0)
  ) u_barrier (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(paced_push[PacedBarrier]),
      .push_ready_o(bar_ready),
      .push_data_i (bar_push_entry),
      .pop_valid_o (bar_valid),
      .pop_ready_i (bar_pop_i),
      .pop_data_o  (bar_head),
      .count_o     (bar_count)
  );

  assign bar_due_o  = bar_valid && (bar_head.captured == delivered_q);
  assign bar_stop_o = (bar_head.msg.opcode == OpStop);
  assign bar_tag_o  = bar_head.msg.tag;

  // event classes
  logic [  EventClasses-1:0] event_ready;
  logic [  EventClasses-1:0] event_stored;
  logic [EventCountBits-1:0] event_count [EventClasses];

  for (genvar index = 0; index < EventClasses; index++) begin : gen_event
    crn_fifo #(
        .Width(MsgBits),
        .Depth(Cfg.event_credits),
        .Ram  (1'b0)
    ) u_event (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear_i),
        .push_valid_i(paced_push[index+1]),
        .push_ready_o(event_ready[index]),
        .push_data_i (in_msg),
        .pop_valid_o (event_stored[index]),
        .pop_ready_i (event_ready_i[index] && !fence_i),
        .pop_data_o  (event_msg_o[index]),
        .count_o     (event_count[index])
    );
  end

  // messages of a fenced module are held until the clear empties the fifos
  assign resp_valid_o  = resp_stored && !fence_i;
  assign event_valid_o = event_stored & {EventClasses{!fence_i}};

  // containment barrier, due once every beat received before the fence has been delivered
  logic fence_q;
  logic contain_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q <= 1'b0;
      contain_pending_q <= 1'b0;
    end else begin
      fence_q <= fence_i;
      if (fence_i && !fence_q) begin
        contain_pending_q <= 1'b1;
      end else if ((contain_pop_i && contain_due_o) || clear_i) begin
        contain_pending_q <= 1'b0;
      end
    end
  end

  assign contain_due_o = contain_pending_q && !in_valid_q && !bar_valid &&
      (received_q == delivered_q);

  // A placed barrier keeps its credit until it leaves the stream for the ordering unit, so a
  // module whose barriers back up is held back by its barrier credits alone.
  logic [BarrierCountBits-1:0] bar_placed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bar_placed_q <= '0;
    end else if (clear_i) begin
      bar_placed_q <= '0;
    end else begin
      bar_placed_q <= bar_placed_q + BarrierCountBits'(bar_pop_i) - BarrierCountBits'(bar_free_i);
    end
  end

  // entries freed per paced class
  logic [PacedClasses-1:0] paced_freed;

  assign paced_freed[PacedBarrier] = bar_free_i;
  for (genvar index = 0; index < EventClasses; index++) begin : gen_event_freed
    assign paced_freed[index+1] = event_valid_o[index] && event_ready_i[index];
  end

  // bulk credit return, the reset advertisement is the initial owed count
  logic [BulkCountBits-1:0] bulk_owed_q;
  logic bulk_pulse;

  assign bulk_pulse = run_q && !fence_i && (bulk_owed_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bulk_owed_q <= BulkCredits;
      bulk_held_q <= '0;
    end else if (clear_i) begin
      bulk_owed_q <= BulkCredits;
      bulk_held_q <= '0;
    end else begin
      bulk_owed_q <= bulk_owed_q - BulkCountBits'(bulk_pulse) + BulkCountBits'(bulk_pop) +
          BulkCountBits'(bulk_return);
      bulk_held_q <= bulk_held_q + BulkCountBits'(bulk_pulse) - BulkCountBits'(bulk_used);
    end
  end

  // paced credit return
  logic [PacedCountBits-1:0] paced_advert_q[PacedClasses];
  logic [PacedCountBits-1:0] paced_owed_q  [PacedClasses];
  logic [  PacedClasses-1:0] paced_grant_q;
  logic [  PacedClasses-1:0] paced_take;
  logic [  PacedClasses-1:0] paced_advert;
  logic [  PacedClasses-1:0] paced_pulse;

  always_comb begin
    for (int unsigned index = 0; index < PacedClasses; index++) begin
      paced_advert[index] = run_q && !fence_i && (paced_advert_q[index] != '0);
      pace_req_o[index]   = run_q && !fence_i && (paced_advert_q[index] == '0) &&
          (paced_owed_q[index] != '0);
      paced_take[index]   = pace_req_o[index] && pace_grant_i[index];
      paced_pulse[index]  = paced_advert[index] || (paced_grant_q[index] && !fence_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      paced_grant_q <= '0;
      for (int unsigned index = 0; index < PacedClasses; index++) begin
        paced_advert_q[index] <= paced_depth(index);
        paced_owed_q[index]   <= '0;
        paced_held_q[index]   <= '0;
      end
    end else if (clear_i) begin
      paced_grant_q <= '0;
      for (int unsigned index = 0; index < PacedClasses; index++) begin
        paced_advert_q[index] <= paced_depth(index);
        paced_owed_q[index]   <= '0;
        paced_held_q[index]   <= '0;
      end
    end else begin
      // a grant taken as the fence rises keeps its credit until the clear
      paced_grant_q <= paced_take | (paced_grant_q & {PacedClasses{fence_i}});
      for (int unsigned index = 0; index < PacedClasses; index++) begin
        paced_advert_q[index] <= paced_advert_q[index] - PacedCountBits'(paced_advert[index]);
        paced_owed_q[index] <= paced_owed_q[index] - PacedCountBits'(paced_take[index]) +
            PacedCountBits'(paced_freed[index]) + PacedCountBits'(paced_return[index]);
        paced_held_q[index] <= paced_held_q[index] + PacedCountBits'(paced_pulse[index]) -
            PacedCountBits'(paced_used[index]);
      end
    end
  end

  // statistics events of the flit checked in this cycle
  always_comb begin
    stat_o = '0;
    stat_o.bulk = bulk_push;
    stat_o.packet = bulk_push && in_side_q.last;
    stat_o.ctl[ClsResp] = resp_push;
    stat_o.ctl[ClsBarrier] = paced_push[PacedBarrier];
    stat_o.ctl[ClsEventHost] = paced_push[1];
    stat_o.ctl[ClsEventPe0] = paced_push[2];
    stat_o.ctl[ClsEventPe1] = paced_push[3];
    stat_o.preempt = (resp_push || (paced_push != '0)) && packet_open_q;
    stat_o.no_credit = run_q && !bulk_has_credit;
  end

  assign link_credit_o.bulk = bulk_pulse;
  assign link_credit_o.barrier = paced_pulse[0];
  assign link_credit_o.event_host = paced_pulse[1];
  assign link_credit_o.event_pe0 = paced_pulse[2];
  assign link_credit_o.event_pe1 = paced_pulse[3];

`ifndef SYNTHESIS
  // a held credit always has a free entry behind it
  bulk_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bulk_push |-> bulk_data_ready && bulk_side_ready);
  barrier_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) paced_push[PacedBarrier] |-> bar_ready);
  event_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (paced_push[PacedClasses-1:1] & ~event_ready) == '0);
  bulk_fifos_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bulk_valid_o == bulk_side_valid && bulk_count == bulk_side_count);

  // credits conserved per lane and class
  bulk_credits_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(bulk_held_q) + 32'(bulk_owed_q) + 32'(bulk_count) == Cfg.bulk_credits);
  barrier_credits_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(paced_held_q[0]) + 32'(paced_owed_q[0]) + 32'(paced_advert_q[0]) +
      32'(paced_grant_q[0]) + 32'(bar_count) + 32'(bar_placed_q) == Cfg.barrier_credits);
  for (genvar index = 0; index < EventClasses; index++) begin : gen_event_sva
    event_credits_conserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(paced_held_q[index+1]) + 32'(paced_owed_q[index+1]) + 32'(paced_advert_q[index+1]) +
        32'(paced_grant_q[index+1]) + 32'(event_count[index]) == Cfg.event_credits);
  end
  resp_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(resp_count) <= Cfg.resp_credits);

  // pacing handshake
  grant_only_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pace_grant_i & ~pace_req_o) == '0);
  barrier_pop_only_when_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bar_pop_i |-> bar_due_o);
  barrier_free_only_when_placed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bar_free_i |-> bar_placed_q != '0);
  barrier_opcode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bar_valid |-> bar_head.msg.opcode inside {OpStop, OpFlush});
  bulk_not_past_barrier :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(bulk_pop && bar_due_o));
  packet_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) packet_beats_q <= PacketMax);
  no_credit_while_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_i |-> link_credit_o == '0);
  nothing_taken_while_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_q && fence_i |-> !in_valid_q);
  clear_only_when_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> fence_i);
  link_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(link_valid_i));
`endif

endmodule
