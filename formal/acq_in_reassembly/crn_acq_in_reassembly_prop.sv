module crn_acq_in_reassembly_prop #(
    parameter bit Strengthen = 1'b1
) (
    input logic clk_i,

    input logic                                           link_valid_i,
    input logic                   [crn_pkg::DataBits-1:0] link_data_i,
    input crn_pkg::crn_acq_side_t                         link_side_i,
    input logic                                           resp_ready_i,
    input logic                   [                  2:0] event_ready_i,
    input logic                   [                  3:0] pace_grant_i,
    input logic                                           bulk_ready_i,
    input logic                                           bar_pop_i,
    input logic                                           bar_free_i,
    input logic                                           pick_i
);

  import crn_pkg::*;

  localparam crn_cfg_t Cfg = CrnCfgReduced;
  localparam int unsigned CountBits = 8;
  localparam int unsigned PacketBits = $clog2(SegmentBeats + 1);
  localparam int unsigned TagBits = DataBits + 1 + TrigIdBits;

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

  // One beat is tracked, the one sent in the first cycle in which the solver raises pick_i. Its
  // contents are the free initial value of a register that never changes, and no other beat
  // carries the same contents.
  localparam int unsigned Slots = Cfg.bulk_credits;
  localparam int unsigned PtrBits = $clog2(Slots);
  localparam int unsigned SlotCountBits = $clog2(Slots + 1);
  localparam int unsigned FlightBits = $clog2(Slots + 2);

  logic [TagBits-1:0] tracked_tag;
  logic [TagBits-1:0] send_tag;
  logic [TagBits-1:0] pop_tag;
  logic tracked_send;
  logic pop_tracked;
  logic [FlightBits-1:0] flight_q;
  logic tracking_q;
  logic done_q;
  logic [FlightBits-1:0] ahead_q;

  // the tag is the whole beat, data and sideband
  assign send_tag = {link_data_i, link_side_i.mark, link_side_i.trig_id};
  assign pop_tag = {bulk_data, bulk_mark, bulk_trig_id};
  assign tracked_send = bulk_send && pick_i && !tracking_q && !done_q;
  assign pop_tracked = tracking_q && (ahead_q == '0);

  always_ff @(posedge clk_i) begin
    tracked_tag <= tracked_tag;
  end

  // beats in the link, and those of them ahead of the tracked beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
      tracking_q <= 1'b0;
      done_q <= 1'b0;
      ahead_q <= '0;
    end else begin
      flight_q <= flight_q + FlightBits'(bulk_send) - FlightBits'(bulk_pop);
      if (tracked_send) begin
        tracking_q <= 1'b1;
        ahead_q <= flight_q - FlightBits'(bulk_pop);
      end else if (tracking_q && bulk_pop) begin
        if (ahead_q == '0) begin
          tracking_q <= 1'b0;
          done_q <= 1'b1;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  // Link state that makes the property inductive. The bulk path is the input register followed
  // by the two fifos in step, and each stored beat sits at its distance from the read pointer.
  logic in_bulk;
  logic [SlotCountBits-1:0] stored;
  logic [PtrBits-1:0] read_ptr;
  logic [TagBits-1:0] in_tag;
  logic [TagBits-1:0] slot_tag[Slots];
  logic [PtrBits-1:0] slot_place[Slots];

  assign in_bulk  = dut.in_valid_q && !dut.in_side_q.ctl;
  assign stored   = dut.bulk_count;
  assign read_ptr = dut.u_bulk_data.gen_flops.read_ptr_q;
  assign in_tag   = {dut.in_data_q, dut.in_side_q.mark, dut.in_side_q.trig_id};

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      slot_tag[slot] = {
        dut.u_bulk_data.gen_flops.data_q[slot], dut.u_bulk_side.gen_flops.data_q[slot]
      };
      slot_place[slot] = PtrBits'(slot) - read_ptr;
    end
  end

  logic credits_match;
  logic fifos_in_step;
  logic framing_match;
  logic counts_match;
  logic [Slots-1:0] slot_ok;
  logic in_ok;

  assign credits_match = (held_q <= CountBits'(Slots)) &&
      (CountBits'(dut.bulk_held_q) == held_q + CountBits'(in_bulk)) &&
      (CountBits'(dut.bulk_held_q) + CountBits'(dut.bulk_owed_q) + CountBits'(stored) ==
       CountBits'(Slots));

  assign fifos_in_step = (dut.bulk_side_count == stored) &&
      (dut.u_bulk_side.gen_flops.read_ptr_q == read_ptr) &&
      (dut.u_bulk_data.gen_flops.write_ptr_q == read_ptr + PtrBits'(stored)) &&
      (dut.u_bulk_side.gen_flops.write_ptr_q == read_ptr + PtrBits'(stored));

  assign framing_match = in_bulk ?
      ((dut.in_side_q.cls == ClsResp) && (dut.in_side_q.first == !dut.packet_open_q) &&
       (dut.in_side_q.first || (dut.packet_beats_q != PacketBits'(SegmentBeats))) &&
       (packet_open_q == !dut.in_side_q.last) &&
       (packet_beats_q == (dut.in_side_q.first ? PacketBits'(1) : dut.packet_beats_q + 1'b1))) :
      ((packet_open_q == dut.packet_open_q) && (packet_beats_q == dut.packet_beats_q));

  assign counts_match = (flight_q == FlightBits'(stored) + FlightBits'(in_bulk)) &&
      !(tracking_q && done_q) && (!tracking_q || (ahead_q < flight_q));

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      slot_ok[slot] = (SlotCountBits'(slot_place[slot]) >= stored) ||
          ((slot_tag[slot] == tracked_tag) ==
           (tracking_q && (ahead_q == FlightBits'(slot_place[slot]))));
    end
  end

  assign in_ok = !in_bulk ||
      ((in_tag == tracked_tag) == (tracking_q && (ahead_q == FlightBits'(stored))));

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      assume (!link_valid_i);
    end else begin
      assume (!bulk_send || ((held_q != '0) && framing_ok));
      assume (!bulk_send || ((send_tag == tracked_tag) == tracked_send));
      assume ((pace_grant_i & ~pace_req) == '0);
      assume (!bar_pop_i || bar_due);
      assume (!bar_free_i || (dut.bar_placed_q != '0));
    end
  end

  // the tracked beat leaves at its own position and nowhere else
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!bulk_pop || ((pop_tag == tracked_tag) == pop_tracked));
      assert (!bulk_pop || (flight_q != '0));
    end
  end

  // the invariants, which a bounded run leaves out to check the property alone
  always_ff @(posedge clk_i) begin
    if (rst_ni && Strengthen) begin
      assert (credits_match);
      assert (fifos_in_step);
      assert (framing_match);
      assert (counts_match);
      assert (slot_ok == '1);
      assert (in_ok);
    end
  end
`else
  tracked_beat_in_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bulk_pop |-> (pop_tag == tracked_tag) == pop_tracked);
  no_beat_from_nowhere :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bulk_pop |-> flight_q != '0);
  link_state_inductive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credits_match && fifos_in_step && framing_match && counts_match && slot_ok == '1 && in_ok);
`endif

endmodule
