module crn_acq_in_reassembly_prop (
    input logic clk_i,

    input logic                                           link_valid_i,
    input logic                   [crn_pkg::DataBits-1:0] link_data_i,
    input crn_pkg::crn_acq_side_t                         link_side_i,
    input logic                                           resp_ready_i,
    input logic                   [                  2:0] event_ready_i,
    input logic                   [                  3:0] pace_grant_i,
    input logic                                           bulk_ready_i,
    input logic                                           bar_pop_i,
    input logic                                           bar_free_i
);

  import crn_pkg::*;

  localparam crn_cfg_t Cfg = CrnCfgReduced;
  localparam int unsigned BeatBits = 8;
  localparam int unsigned CountBits = 8;
  localparam int unsigned PacketBits = $clog2(SegmentBeats + 1);
  localparam int unsigned TagDataBits = 8;
  localparam int unsigned TagBits = TagDataBits + 1 + TrigIdBits;

  // reset in the first cycle only
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  crn_acq_credit_t link_credit;
  logic resp_valid;
  crn_ctl_msg_t resp_msg;
  logic [2:0] event_valid;
  crn_ctl_msg_t [2:0] event_msg;
  logic [3:0] pace_req;
  logic bulk_valid;
  logic [DataBits-1:0] bulk_data;
  logic bulk_mark;
  logic [TrigIdBits-1:0] bulk_trig_id;
  logic bar_due;
  logic bar_stop;
  logic [MsgTagBits-1:0] bar_tag;

  crn_acq_in_link #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_valid_i  (link_valid_i),
      .link_data_i   (link_data_i),
      .link_side_i   (link_side_i),
      .link_credit_o (link_credit),
      .resp_valid_o  (resp_valid),
      .resp_msg_o    (resp_msg),
      .resp_ready_i  (resp_ready_i),
      .event_valid_o (event_valid),
      .event_msg_o   (event_msg),
      .event_ready_i (event_ready_i),
      .pace_req_o    (pace_req),
      .pace_grant_i  (pace_grant_i),
      .bulk_valid_o  (bulk_valid),
      .bulk_data_o   (bulk_data),
      .bulk_mark_o   (bulk_mark),
      .bulk_trig_id_o(bulk_trig_id),
      .bulk_ready_i  (bulk_ready_i),
      .bar_due_o     (bar_due),
      .bar_stop_o    (bar_stop),
      .bar_tag_o     (bar_tag),
      .bar_pop_i     (bar_pop_i),
      .bar_free_i    (bar_free_i),
      .stat_o        (),
      .fence_i       (1'b0),
      .clear_i       (1'b0),
      .contain_due_o (),
      .contain_pop_i (1'b0)
  );

  // bulk credits and packet framing of a well-behaved module
  logic bulk_send;
  logic bulk_pop;
  logic [CountBits-1:0] held_q;
  logic packet_open_q;
  logic [PacketBits-1:0] packet_beats_q;
  logic framing_ok;

  assign bulk_send = link_valid_i && !link_side_i.ctl;
  assign bulk_pop  = bulk_valid && bulk_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      packet_open_q <= 1'b0;
      packet_beats_q <= '0;
    end else begin
      held_q <= held_q + CountBits'(link_credit.bulk) - CountBits'(bulk_send);
      if (bulk_send) begin
        packet_open_q  <= !link_side_i.last;
        packet_beats_q <= link_side_i.first ? PacketBits'(1) : packet_beats_q + 1'b1;
      end
    end
  end

  assign framing_ok = (link_side_i.cls == ClsResp) && (link_side_i.first == !packet_open_q) &&
      (link_side_i.first || (packet_beats_q != PacketBits'(SegmentBeats)));

  // One beat is tracked. Its number and contents are the free initial values of two registers
  // that never change, and no other beat carries the same contents.
  logic [BeatBits-1:0] tracked_number;
  logic [TagBits-1:0] tracked_tag;
  logic [BeatBits:0] sent_q;
  logic [BeatBits:0] delivered_q;
  logic [TagBits-1:0] send_tag;
  logic [TagBits-1:0] pop_tag;
  logic pop_tracked;

  // The tag is the sideband and the low data bits. Every data bit takes the same path through the
  // receiver, and the rest are left out to keep the solver fast.
  assign send_tag = {link_data_i[TagDataBits-1:0], link_side_i.mark, link_side_i.trig_id};
  assign pop_tag = {bulk_data[TagDataBits-1:0], bulk_mark, bulk_trig_id};
  assign pop_tracked = (delivered_q == {1'b0, tracked_number});

  always_ff @(posedge clk_i) begin
    tracked_number <= tracked_number;
    tracked_tag <= tracked_tag;
  end

  // counters stop one past the tracked beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
      delivered_q <= '0;
    end else begin
      if (bulk_send && (sent_q <= {1'b0, tracked_number})) begin
        sent_q <= sent_q + 1'b1;
      end
      if (bulk_pop && (delivered_q <= {1'b0, tracked_number})) begin
        delivered_q <= delivered_q + 1'b1;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      assume (!link_valid_i);
    end else begin
      assume (!bulk_send || ((held_q != '0) && framing_ok));
      assume (!bulk_send || ((send_tag == tracked_tag) == (sent_q == {1'b0, tracked_number})));
      assume ((pace_grant_i & ~pace_req) == '0);
      assume (!bar_pop_i || bar_due);
      assume (!bar_free_i || (dut.bar_placed_q != '0));
    end
  end

  // the tracked beat leaves at its own position and nowhere else
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!bulk_pop || ((pop_tag == tracked_tag) == pop_tracked));
      assert (delivered_q <= sent_q);
    end
  end
`else
  tracked_beat_in_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bulk_pop |-> (pop_tag == tracked_tag) == pop_tracked);
  no_beat_from_nowhere :
  assert property (@(posedge clk_i) disable iff (!rst_ni) delivered_q <= sent_q);
`endif

endmodule
