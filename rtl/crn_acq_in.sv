module crn_acq_in #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    parameter int unsigned Stream = 0,
    localparam int unsigned EventClasses = 3,
    localparam int unsigned PacedClasses = 4,
    localparam int unsigned Rings = Cfg.mem_ports,
    localparam int unsigned BacklogBits = crn_pkg::crn_backlog_bits(Cfg)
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

    output logic                  barrier_valid_o,
    output crn_pkg::crn_barrier_t barrier_o,
    input  logic                  barrier_ready_i,

    output logic [PacedClasses-1:0] pace_req_o,
    input  logic [PacedClasses-1:0] pace_grant_i,

    input logic                        trig_sent_i,
    input logic [crn_pkg::MsgBits-1:0] trig_ts_i,

    input  crn_pkg::crn_circ_entry_t entry_next_i,
    input  logic                     entry_pending_i,
    output logic                     entry_apply_o,

    input  logic       arm_i,
    input  logic       stop_i,
    input  logic       flush_i,
    output logic [1:0] reg_return_o,

    output logic               [Rings-1:0]                  desc_valid_o,
    output crn_pkg::crn_desc_t [Rings-1:0]                  desc_o,
    input  logic               [Rings-1:0]                  issue_i,
    input  logic               [Rings-1:0][            4:0] issue_beats_i,
    output logic               [Rings-1:0][BacklogBits-1:0] backlog_o,

    output logic [Rings-1:0]                        wdat_valid_o,
    output logic [Rings-1:0][crn_pkg::DataBits-1:0] wdat_data_o,
    output logic [Rings-1:0]                        wdat_last_o,
    input  logic [Rings-1:0]                        wdat_ready_i,

    output logic [Rings-1:0] port_busy_o,

    output logic                                                   pe_pkt_ready_o,
    output logic                                                   pe_pkt_port_o,
    output logic [                  4:0]                           pe_pkt_len_o,
    output logic [      BacklogBits-1:0]                           pe_backlog_o,
    input  logic                                                   pe_pkt_grant_i,
    output logic                                                   pe_beat_valid_o,
    output logic [crn_pkg::DataBits-1:0]                           pe_beat_data_o,
    input  logic                                                   pe_beat_pop_i,
    output logic                                                   pe_abort_o,
    output logic [     Cfg.pe_ports-1:0]                           pe_gap_valid_o,
    output logic [     Cfg.pe_ports-1:0][crn_pkg::PayloadBits-1:0] pe_gap_seq_o,
    input  logic [     Cfg.pe_ports-1:0]                           pe_gap_ready_i,
    input  logic [     Cfg.pe_ports-1:0]                           pe_fence_i,
    output logic [     Cfg.pe_ports-1:0]                           pe_busy_o,

    output logic [crn_pkg::SeqBits-1:0] accepted_seq_o,
    output logic [crn_pkg::SeqBits-1:0] issued_seq_o,
    output crn_pkg::crn_ring_issue_t [Rings-1:0] ring_issue_o,

    input logic stop_done_i,
    input logic done_error_i,

    output crn_pkg::crn_stream_state_e        state_o,
    output crn_pkg::crn_trig_rec_t            trig_rec_o,
    output logic                       [31:0] stat_discard_o,

    output crn_pkg::crn_acq_stat_t stat_o,

    input  logic                                fence_i,
    input  logic                                clear_i,
    output logic                                quiet_o,
    input  logic                                teardown_i,
    input  logic                    [Rings-1:0] ring_lost_i,
    input  crn_pkg::crn_ack_state_t [Rings-1:0] ring_ack_i,
    input  logic                    [Rings-1:0] mem_fence_i,
    input  logic                    [Rings-1:0] mem_quiet_i
);

  import crn_pkg::*;

  localparam int unsigned SegBeatBits = $clog2(SegmentBeats);
  localparam int unsigned SegAddrBits = LocalAddrBits - SegBeatBits - 6;
  localparam int unsigned PtrBits = $clog2(Cfg.seg_buf_beats) + 1;

  // a stop ends the same way with an error, which crn_regs reports
  logic unused_done_error;
  assign unused_done_error = done_error_i;

  // statistics events, registered here at their source
  crn_acq_stat_t link_stat;
  logic stat_seg_drop;
  logic stat_gap;
  logic [GapBeatBits-1:0] stat_gap_beats;
  crn_acq_stat_t stat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      stat_q <= link_stat;
      stat_q.seg_drop <= stat_seg_drop;
      stat_q.gap <= stat_gap;
      stat_q.gap_beats <= stat_gap_beats;
    end
  end

  assign stat_o = stat_q;

  // link receiver to stream stage
  logic bulk_valid;
  logic [DataBits-1:0] bulk_data;
  logic bulk_mark;
  logic [TrigIdBits-1:0] bulk_trig_id;
  logic bulk_ready;
  logic bar_due;
  logic bar_stop;
  logic [MsgTagBits-1:0] bar_tag;
  logic bar_pop;
  logic link_contain_due;
  logic contain_due;
  logic contain_pop;
  logic teardown_due;
  logic barriers_idle;
  logic bar_free;

  crn_acq_in_link #(
      .Cfg(Cfg)
  ) u_link (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_valid_i  (link_valid_i),
      .link_data_i   (link_data_i),
      .link_side_i   (link_side_i),
      .link_credit_o (link_credit_o),
      .resp_valid_o  (resp_valid_o),
      .resp_msg_o    (resp_msg_o),
      .resp_ready_i  (resp_ready_i),
      .event_valid_o (event_valid_o),
      .event_msg_o   (event_msg_o),
      .event_ready_i (event_ready_i),
      .pace_req_o    (pace_req_o),
      .pace_grant_i  (pace_grant_i),
      .bulk_valid_o  (bulk_valid),
      .bulk_data_o   (bulk_data),
      .bulk_mark_o   (bulk_mark),
      .bulk_trig_id_o(bulk_trig_id),
      .bulk_ready_i  (bulk_ready),
      .bar_due_o     (bar_due),
      .bar_stop_o    (bar_stop),
      .bar_tag_o     (bar_tag),
      .bar_pop_i     (bar_pop),
      .bar_free_i    (bar_free),
      .stat_o        (link_stat),
      .fence_i       (fence_i),
      .clear_i       (clear_i),
      .contain_due_o (link_contain_due),
      .contain_pop_i (contain_pop)
  );

  // stream stage to segment buffer and descriptor queue
  logic wr;
  logic wr_first;
  logic [DataBits-1:0] wr_data;
  logic rollback;
  logic seg_drop;
  logic space;
  logic push;
  logic push_gap;
  logic [SeqBits-1:0] push_seq;
  logic [Rings-1:0] push_set;
  logic push_ordered;
  logic [Rings-1:0][SegAddrBits-1:0] push_seg;
  logic [SegBeatBits-1:0] push_beat;
  logic ring_set;
  logic [Rings-1:0] live;
  logic [Rings-1:0][SeqBits-1:0] ring_issued;
  logic to_gap;
  logic to_gap_merge;
  logic close_tail;
  logic close_gap;
  logic desc_full;
  logic tail_open_gap;
  logic tail_open_data;

  crn_acq_in_stream #(
      .Cfg(Cfg)
  ) u_stream (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bulk_valid_i    (bulk_valid),
      .bulk_data_i     (bulk_data),
      .bulk_mark_i     (bulk_mark),
      .bulk_trig_id_i  (bulk_trig_id),
      .bulk_ready_o    (bulk_ready),
      .bar_due_i       (bar_due),
      .bar_stop_i      (bar_stop),
      .bar_tag_i       (bar_tag),
      .bar_pop_o       (bar_pop),
      .bar_free_o      (bar_free),
      .barrier_valid_o (barrier_valid_o),
      .barrier_o       (barrier_o),
      .barrier_ready_i (barrier_ready_i),
      .trig_sent_i     (trig_sent_i),
      .trig_ts_i       (trig_ts_i),
      .entry_next_i    (entry_next_i),
      .entry_pending_i (entry_pending_i),
      .entry_apply_o   (entry_apply_o),
      .arm_i           (arm_i),
      .stop_i          (stop_i),
      .flush_i         (flush_i),
      .stop_done_i     (stop_done_i),
      .reg_return_o    (reg_return_o),
      .state_o         (state_o),
      .trig_rec_o      (trig_rec_o),
      .stat_discard_o  (stat_discard_o),
      .stat_seg_drop_o (stat_seg_drop),
      .stat_gap_o      (stat_gap),
      .stat_gap_beats_o(stat_gap_beats),
      .accepted_seq_o  (accepted_seq_o),
      .wr_o            (wr),
      .wr_first_o      (wr_first),
      .wr_data_o       (wr_data),
      .rollback_o      (rollback),
      .seg_drop_o      (seg_drop),
      .space_i         (space),
      .push_o          (push),
      .push_gap_o      (push_gap),
      .push_seq_o      (push_seq),
      .push_set_o      (push_set),
      .push_ordered_o  (push_ordered),
      .push_seg_o      (push_seg),
      .push_beat_o     (push_beat),
      .ring_set_o      (ring_set),
      .live_o          (live),
      .to_gap_o        (to_gap),
      .to_gap_merge_i  (to_gap_merge),
      .close_tail_o    (close_tail),
      .close_gap_o     (close_gap),
      .desc_full_i     (desc_full),
      .tail_open_gap_i (tail_open_gap),
      .tail_open_data_i(tail_open_data),
      .fence_i         (fence_i),
      .clear_i         (clear_i),
      .contain_due_i   (contain_due),
      .contain_pop_o   (contain_pop),
      .barriers_idle_o (barriers_idle),
      .teardown_due_i  (teardown_due),
      .ring_lost_i     (ring_lost_i),
      .ring_ack_i      (ring_ack_i),
      .ring_issued_i   (ring_issued),
      .issued_seq_i    (issued_seq_o)
  );

  // descriptor queue with one reader per ring, and the segment buffer they read
  logic [Rings-1:0] hold;
  logic [Rings-1:0] take;
  logic [Rings-1:0][PtrBits-1:0] take_ptr;
  logic [Rings-1:0] data_issue;
  logic [Rings-1:0][4:0] data_beats;
  logic [Rings-1:0][PtrBits-1:0] issue_ptr;
  logic [Rings-1:0] unread;
  logic [Rings-1:0] read_busy;
  logic seg_room;
  logic pe_free;
  logic pe_read;
  logic [PtrBits-2:0] pe_addr;
  logic [DataBits-1:0] pe_data;
  logic [PtrBits-1:0] write_ptr;

  crn_acq_in_desc #(
      .Cfg(Cfg)
  ) u_desc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_i          (push),
      .push_gap_i      (push_gap),
      .push_seq_i      (push_seq),
      .push_set_i      (push_set),
      .push_ordered_i  (push_ordered),
      .push_seg_i      (push_seg),
      .push_beat_i     (push_beat),
      .ring_set_i      (ring_set),
      .live_i          (live),
      .to_gap_i        (to_gap),
      .to_gap_merge_o  (to_gap_merge),
      .close_tail_i    (close_tail),
      .close_gap_i     (close_gap),
      .accepted_i      (accepted_seq_o),
      .full_o          (desc_full),
      .tail_open_gap_o (tail_open_gap),
      .tail_open_data_o(tail_open_data),
      .desc_valid_o    (desc_valid_o),
      .desc_o          (desc_o),
      .issue_i         (issue_i),
      .issue_beats_i   (issue_beats_i),
      .backlog_o       (backlog_o),
      .ring_issued_o   (ring_issued),
      .issued_seq_o    (issued_seq_o),
      .ring_issue_o    (ring_issue_o),
      .hold_o          (hold),
      .lost_i          (ring_lost_i),
      .write_ptr_i     (write_ptr),
      .seg_room_i      (seg_room),
      .issue_ptr_i     (issue_ptr),
      .unread_i        (unread),
      .data_issue_o    (data_issue),
      .data_beats_o    (data_beats),
      .take_o          (take),
      .take_ptr_o      (take_ptr)
  );

  crn_acq_in_segbuf #(
      .Cfg(Cfg)
  ) u_segbuf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_i         (wr),
      .wr_first_i   (wr_first),
      .wr_data_i    (wr_data),
      .rollback_i   (rollback),
      .space_o      (space),
      .seg_room_o   (seg_room),
      .write_ptr_o  (write_ptr),
      .issue_i      (data_issue),
      .issue_beats_i(data_beats),
      .take_i       (take),
      .take_ptr_i   (take_ptr),
      .hold_i       (hold),
      .lost_i       (ring_lost_i),
      .issue_ptr_o  (issue_ptr),
      .unread_o     (unread),
      .busy_o       (read_busy),
      .wdat_valid_o (wdat_valid_o),
      .wdat_data_o  (wdat_data_o),
      .wdat_last_o  (wdat_last_o),
      .wdat_ready_i (wdat_ready_i),
      .pe_free_o    (pe_free),
      .pe_read_i    (pe_read),
      .pe_addr_i    (pe_addr),
      .pe_data_o    (pe_data)
  );

  assign port_busy_o = hold | read_busy;

  // The bridges fence and drain their own ports. A ring leaves the stream with the loss reported
  // by the circuit table, so the fence and quiet of the memory ports are not used here.
  logic unused_mem;
  assign unused_mem = ^{mem_fence_i, mem_quiet_i};

  // processing copy
  crn_acq_in_pe #(
      .Cfg(Cfg)
  ) u_pe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .copy_i      (entry_next_i.enable && entry_next_i.pe_enable),
      .copy_port_i (entry_next_i.pe_port),
      .apply_i     (entry_apply_o),
      .admit_i     (wr_first),
      .drop_i      (seg_drop),
      .cut_i       (rollback),
      .close_i     (close_tail),
      .seq_i       (accepted_seq_o[PayloadBits-1:0]),
      .free_i      (pe_free),
      .read_o      (pe_read),
      .addr_o      (pe_addr),
      .data_i      (pe_data),
      .write_ptr_i (write_ptr),
      .space_i     (space),
      .pkt_ready_o (pe_pkt_ready_o),
      .pkt_port_o  (pe_pkt_port_o),
      .pkt_len_o   (pe_pkt_len_o),
      .backlog_o   (pe_backlog_o),
      .pkt_grant_i (pe_pkt_grant_i),
      .beat_valid_o(pe_beat_valid_o),
      .beat_data_o (pe_beat_data_o),
      .beat_pop_i  (pe_beat_pop_i),
      .abort_o     (pe_abort_o),
      .gap_valid_o (pe_gap_valid_o),
      .gap_seq_o   (pe_gap_seq_o),
      .gap_ready_i (pe_gap_ready_i),
      .stop_i      (fence_i),
      .fence_i     (pe_fence_i),
      .busy_o      (pe_busy_o)
  );

  // a failed memory port stops the stream where it stands
  logic teardown_pending_q;

  // from the teardown until its stop is placed
  assign teardown_due = teardown_i || teardown_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      teardown_pending_q <= 1'b0;
    end else if (teardown_i) begin
      teardown_pending_q <= 1'b1;
    end else if (contain_pop) begin
      teardown_pending_q <= 1'b0;
    end
  end

  assign contain_due = link_contain_due || teardown_pending_q;

  // quiet once the containment stop has completed and every descriptor has been issued
  logic contain_placed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      contain_placed_q <= 1'b0;
    end else if (!fence_i) begin
      contain_placed_q <= 1'b0;
    end else if (contain_pop && link_contain_due) begin
      contain_placed_q <= 1'b1;
    end
  end

  assign quiet_o = fence_i && contain_placed_q && barriers_idle && (desc_valid_o == '0) &&
      !tail_open_gap && !tail_open_data && (port_busy_o == '0);

`ifndef SYNTHESIS
  stream_in_range :
  assert property (@(posedge clk_i) Stream < Cfg.acq_ports);
  rings_match_ports :
  assert property (@(posedge clk_i) Rings == RingsMax);
  quiet_only_when_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_o |-> fence_i);
  // the stream holds a disabled entry back from the fence, which covers the link's containment stop
  link_contain_only_when_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_contain_due |-> fence_i);
  contain_pop_only_when_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) contain_pop |-> contain_due);
  contain_placed_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      contain_pop && link_contain_due |-> !contain_placed_q);
`endif

endmodule
