module tb_crn_formal_props;

  localparam int Cycles = 40000;
  localparam int Streams = 2;
  localparam int OrderSlots = 2;
  localparam int Reqs = 3;
  localparam int Ports = 2;
  // sequence bits of the ordering harness, and the cycles of one run from its reset
  localparam int BeatBits = 8;
  localparam int OrderRunCycles = 1500;
  // buffer size of the segment buffer harness
  localparam int SegBeats = 16;
  localparam int SegPtrBits = $clog2(SegBeats) + 1;
  // reorder slots of the reorder buffer harness
  localparam int RobSlots = 4;
  localparam int RobSlotBits = $clog2(RobSlots);

  logic clk = 1'b0;
  int unsigned seed;
  int cycle;

  always #5 clk = !clk;

  // random inputs, drawn after every rising edge
  logic [Streams-1:0] order_accept;
  logic [Streams-1:0] order_bar_new;
  logic [Streams-1:0] order_bar_flush;
  logic [Streams-1:0][1:0] order_bar_source;
  logic [Streams-1:0][5:0] order_bar_tag;
  logic [Streams-1:0][BeatBits-1:0] order_bar_covered;
  logic [Streams-1:0] order_arm;
  logic [OrderSlots-1:0] order_slot_set;
  logic [OrderSlots-1:0] order_slot_valid;
  logic [OrderSlots-1:0] order_slot_stream;
  logic [OrderSlots-1:0] order_form;
  logic [OrderSlots-1:0] order_form_long;
  logic [OrderSlots-1:0] order_ack;
  logic [OrderSlots-1:0] order_ack_error;
  logic order_msg_ready;
  logic [Streams-1:0] order_msg_room;
  logic [Streams-1:0] order_stream_fence;
  logic [Streams-1:0] order_watch;
  logic [Streams-1:0][Ports-1:0] order_owes_pick;
  logic [Streams-1:0][Ports-1:0][BeatBits-1:0] order_issue_pick;

  logic [Reqs-1:0] tags_req_new;
  logic [Reqs-1:0] tags_req_write;
  logic [Reqs-1:0][1:0] tags_req_port;
  logic [Ports-1:0] tags_rd_valid;
  logic [Ports-1:0][7:0] tags_rd_id;
  logic [Ports-1:0] tags_rd_last;
  logic [Ports-1:0][1:0] tags_rd_resp;
  logic [Ports-1:0] tags_wr_valid;
  logic [Ports-1:0][7:0] tags_wr_id;
  logic [Ports-1:0][1:0] tags_wr_resp;
  logic [Ports-1:0] tags_issue;
  logic [Ports-1:0][5:0] tags_issue_tag;
  logic [Ports-1:0][3:0] tags_issue_len;
  logic [Ports-1:0] tags_issue_drop;
  logic [Ports-1:0] tags_mem_step;
  logic [Reqs-1:0] tags_req_step;

  logic rob_alloc;
  logic [1:0] rob_alloc_id;
  logic [1:0] rob_alloc_port;
  logic rob_alloc_long;
  logic rob_alloc_last;
  logic [1:0] rob_alloc_err;
  logic rob_mark;
  logic rob_mark_later;
  logic [Ports-1:0] rob_beat;
  logic [Ports-1:0][RobSlotBits-1:0] rob_beat_slot;
  logic rob_r_ready;

  logic rings_accept;
  logic rings_bar_new;
  logic rings_bar_flush;
  logic [1:0] rings_bar_source;
  logic [5:0] rings_bar_tag;
  logic [BeatBits-1:0] rings_bar_covered;
  logic rings_arm;
  logic [1:0] rings_form;
  logic [1:0] rings_form_long;
  logic [1:0] rings_ack;
  logic [1:0] rings_ack_error;
  logic [1:0] rings_remove;
  logic [1:0][BeatBits-1:0] rings_remove_end;
  logic [1:0] rings_lose;
  logic [1:0] rings_lose_fence;
  logic [1:0] rings_free;
  logic rings_msg_ready;
  logic rings_msg_room;
  logic rings_stream_fence;
  logic rings_entry_pending;
  logic rings_watch;
  logic [1:0] rings_owes_pick;
  logic [1:0][BeatBits-1:0] rings_issue_pick;

  logic changes_accept;
  logic changes_bar_new;
  logic changes_bar_flush;
  logic [1:0] changes_bar_source;
  logic [5:0] changes_bar_tag;
  logic [BeatBits-1:0] changes_bar_covered;
  logic changes_arm;
  logic [1:0] changes_form;
  logic [1:0] changes_form_long;
  logic [1:0] changes_ack;
  logic [1:0] changes_ack_error;
  logic [1:0] changes_remove;
  logic [1:0][BeatBits-1:0] changes_remove_end;
  logic [1:0] changes_add;
  logic [1:0][BeatBits-1:0] changes_add_start;
  logic [1:0] changes_add_context;
  logic [1:0] changes_lose;
  logic [1:0] changes_lose_fence;
  logic [1:0] changes_free;
  logic [1:0] changes_up;
  logic [1:0] changes_leave;
  logic changes_msg_ready;
  logic changes_msg_room;
  logic changes_stream_fence;
  logic changes_entry_pending;
  logic changes_watch;
  logic [1:0] changes_owes_pick;
  logic [1:0][BeatBits-1:0] changes_issue_pick;

  logic seg_wr;
  logic seg_wr_first;
  logic seg_rollback;
  logic [1:0] seg_issue;
  logic [1:0][4:0] seg_issue_beats;
  logic [1:0] seg_take;
  logic [1:0][SegPtrBits-1:0] seg_take_ptr;
  logic [1:0] seg_hold;
  logic [1:0] seg_lost;
  logic [1:0] seg_wdat_ready;
  logic seg_pe_read;
  logic [SegPtrBits-2:0] seg_pe_addr;
  logic seg_watch;
  logic [4:0] seg_watch_offset;

  logic wcmd_chunk_new;
  logic wcmd_chunk_id;
  logic [1:0] wcmd_chunk_port;
  logic wcmd_chunk_page;
  logic [1:0] wcmd_chunk_beat;
  logic wcmd_chunk_long;
  logic wcmd_chunk_two;
  logic wcmd_chunk_err;
  logic wcmd_done;
  logic wcmd_gnt;
  logic [1:0] wcmd_gnt_tag;
  logic wcmd_cmd_ready;
  logic [Ports-1:0] wcmd_bresp;
  logic [Ports-1:0][1:0] wcmd_bresp_tag;
  logic wcmd_b_ready;

  crn_order_flush_prop #(
      .Streams (Streams),
      .BeatBits(BeatBits)
  ) u_order (
      .clk_i         (clk),
      .accept_i      (order_accept),
      .bar_new_i     (order_bar_new),
      .bar_flush_i   (order_bar_flush),
      .bar_source_i  (order_bar_source),
      .bar_tag_i     (order_bar_tag),
      .bar_covered_i (order_bar_covered),
      .arm_i         (order_arm),
      .slot_set_i    (order_slot_set),
      .slot_valid_i  (order_slot_valid),
      .slot_stream_i (order_slot_stream),
      .form_i        (order_form),
      .form_long_i   (order_form_long),
      .ack_i         (order_ack),
      .ack_error_i   (order_ack_error),
      .msg_ready_i   (order_msg_ready),
      .msg_room_i    (order_msg_room),
      .stream_fence_i(order_stream_fence),
      .watch_i       (order_watch),
      .owes_pick_i   (order_owes_pick),
      .issue_pick_i  (order_issue_pick)
  );

  crn_order_rings_prop #(
      .BeatBits(BeatBits),
      .Changes (1'b0)
  ) u_rings (
      .clk_i          (clk),
      .accept_i       (rings_accept),
      .bar_new_i      (rings_bar_new),
      .bar_flush_i    (rings_bar_flush),
      .bar_source_i   (rings_bar_source),
      .bar_tag_i      (rings_bar_tag),
      .bar_covered_i  (rings_bar_covered),
      .arm_i          (rings_arm),
      .form_i         (rings_form),
      .form_long_i    (rings_form_long),
      .ack_i          (rings_ack),
      .ack_error_i    (rings_ack_error),
      .remove_i       (rings_remove),
      .remove_end_i   (rings_remove_end),
      .add_i          ('0),
      .add_start_i    ('0),
      .add_context_i  ('0),
      .lose_i         (rings_lose),
      .lose_fence_i   (rings_lose_fence),
      .free_i         (rings_free),
      .up_i           ('0),
      .leave_i        ('0),
      .msg_ready_i    (rings_msg_ready),
      .msg_room_i     (rings_msg_room),
      .stream_fence_i (rings_stream_fence),
      .entry_pending_i(rings_entry_pending),
      .watch_i        (rings_watch),
      .owes_pick_i    (rings_owes_pick),
      .issue_pick_i   (rings_issue_pick)
  );

  crn_order_rings_prop #(
      .BeatBits(BeatBits),
      .Contexts(2)
  ) u_changes (
      .clk_i          (clk),
      .accept_i       (changes_accept),
      .bar_new_i      (changes_bar_new),
      .bar_flush_i    (changes_bar_flush),
      .bar_source_i   (changes_bar_source),
      .bar_tag_i      (changes_bar_tag),
      .bar_covered_i  (changes_bar_covered),
      .arm_i          (changes_arm),
      .form_i         (changes_form),
      .form_long_i    (changes_form_long),
      .ack_i          (changes_ack),
      .ack_error_i    (changes_ack_error),
      .remove_i       (changes_remove),
      .remove_end_i   (changes_remove_end),
      .add_i          (changes_add),
      .add_start_i    (changes_add_start),
      .add_context_i  (changes_add_context),
      .lose_i         (changes_lose),
      .lose_fence_i   (changes_lose_fence),
      .free_i         (changes_free),
      .up_i           (changes_up),
      .leave_i        (changes_leave),
      .msg_ready_i    (changes_msg_ready),
      .msg_room_i     (changes_msg_room),
      .stream_fence_i (changes_stream_fence),
      .entry_pending_i(changes_entry_pending),
      .watch_i        (changes_watch),
      .owes_pick_i    (changes_owes_pick),
      .issue_pick_i   (changes_issue_pick)
  );

  crn_acq_in_segbuf_prop #(
      .Beats(SegBeats)
  ) u_segbuf (
      .clk_i         (clk),
      .wr_i          (seg_wr),
      .wr_first_i    (seg_wr_first),
      .rollback_i    (seg_rollback),
      .issue_i       (seg_issue),
      .issue_beats_i (seg_issue_beats),
      .take_i        (seg_take),
      .take_ptr_i    (seg_take_ptr),
      .hold_i        (seg_hold),
      .lost_i        (seg_lost),
      .wdat_ready_i  (seg_wdat_ready),
      .pe_read_i     (seg_pe_read),
      .pe_addr_i     (seg_pe_addr),
      .watch_i       (seg_watch),
      .watch_offset_i(seg_watch_offset)
  );

  crn_tracker_tags_prop #(
      .Reqs(Reqs)
  ) u_tags (
      .clk_i       (clk),
      .req_new_i   (tags_req_new),
      .req_write_i (tags_req_write),
      .req_port_i  (tags_req_port),
      .rd_valid_i  (tags_rd_valid),
      .rd_id_i     (tags_rd_id),
      .rd_last_i   (tags_rd_last),
      .rd_resp_i   (tags_rd_resp),
      .wr_valid_i  (tags_wr_valid),
      .wr_id_i     (tags_wr_id),
      .wr_resp_i   (tags_wr_resp),
      .issue_i     (tags_issue),
      .issue_tag_i (tags_issue_tag),
      .issue_len_i (tags_issue_len),
      .issue_drop_i(tags_issue_drop),
      .mem_step_i  (tags_mem_step),
      .req_step_i  (tags_req_step)
  );

  crn_req_br_rob_prop #(
      .Slots(RobSlots)
  ) u_rob (
      .clk_i       (clk),
      .alloc_i     (rob_alloc),
      .alloc_id_i  (rob_alloc_id),
      .alloc_port_i(rob_alloc_port),
      .alloc_long_i(rob_alloc_long),
      .alloc_last_i(rob_alloc_last),
      .alloc_err_i (rob_alloc_err),
      .mark_i      (rob_mark),
      .mark_later_i(rob_mark_later),
      .beat_i      (rob_beat),
      .beat_slot_i (rob_beat_slot),
      .r_ready_i   (rob_r_ready)
  );

  crn_req_br_wcmd_prop u_wcmd (
      .clk_i       (clk),
      .chunk_new_i (wcmd_chunk_new),
      .chunk_id_i  (wcmd_chunk_id),
      .chunk_port_i(wcmd_chunk_port),
      .chunk_page_i(wcmd_chunk_page),
      .chunk_beat_i(wcmd_chunk_beat),
      .chunk_long_i(wcmd_chunk_long),
      .chunk_two_i (wcmd_chunk_two),
      .chunk_err_i (wcmd_chunk_err),
      .done_i      (wcmd_done),
      .gnt_i       (wcmd_gnt),
      .gnt_tag_i   (wcmd_gnt_tag),
      .cmd_ready_i (wcmd_cmd_ready),
      .bresp_i     (wcmd_bresp),
      .bresp_tag_i (wcmd_bresp_tag),
      .b_ready_i   (wcmd_b_ready)
  );

  // containment harnesses of the three credited links
  localparam int AcqLinks = 8;
  localparam int PeStreams = 8;
  localparam int PeMsgPercent = 20;

  logic acq_link_valid;
  logic [crn_pkg::DataBits-1:0] acq_link_data;
  crn_pkg::crn_acq_side_t acq_link_side;
  logic acq_resp_ready;
  logic [2:0] acq_event_ready;
  logic [3:0] acq_pace_grant;
  logic acq_bulk_ready;
  logic acq_bar_pop;
  logic acq_bar_free;
  logic acq_contain_pop;
  logic acq_fence_rise;
  logic acq_clear_start;
  logic acq_clear_end;

  crn_pkg::crn_circ_ctx_t [1:0] pe_ctx;
  logic pe_cal_valid;
  logic pe_cal_ctx;
  logic [PeStreams-1:0] pe_pkt_ready;
  logic [PeStreams-1:0] pe_pkt_port;
  logic [PeStreams-1:0][4:0] pe_pkt_len;
  logic [PeStreams-1:0][8:0] pe_backlog;
  logic [PeStreams-1:0] pe_beat_valid;
  logic [PeStreams-1:0][crn_pkg::DataBits-1:0] pe_beat_data;
  logic [PeStreams-1:0] pe_abort;
  logic [PeStreams-1:0] pe_gap_valid;
  logic [PeStreams-1:0][crn_pkg::PayloadBits-1:0] pe_gap_seq;
  logic pe_msg_valid;
  crn_pkg::crn_ctl_msg_t pe_msg;
  logic pe_msg_waits;
  logic [1:0] pe_engine_pulse;
  logic [1:0] pe_engine_free;
  logic [1:0][4:0] pe_engine_entries;
  logic pe_fence_rise;
  logic pe_clear_start;
  logic pe_clear_end;

  logic [AcqLinks-1:0] ctl_resp_valid;
  crn_pkg::crn_ctl_msg_t [AcqLinks-1:0] ctl_resp_msg;
  logic [AcqLinks-1:0][2:0] ctl_event_valid;
  crn_pkg::crn_ctl_msg_t [AcqLinks-1:0][2:0] ctl_event_msg;
  logic [AcqLinks-1:0][3:0] ctl_pace_req;
  logic [2:0] ctl_in_valid;
  crn_pkg::crn_ctl_msg_t [2:0] ctl_in_msg;
  logic [2:0] ctl_in_waits;
  logic [1:0] ctl_pe_ready;
  logic ctl_host_event_ready;
  logic ctl_trig_valid;
  logic [crn_pkg::MsgBits-1:0] ctl_trig_event;
  crn_pkg::crn_sw_cfg_t ctl_sw_cfg;
  logic [AcqLinks-1:0] ctl_module_pulse;
  logic [AcqLinks-1:0] ctl_module_free;
  logic [AcqLinks-1:0][7:0] ctl_module_entries;
  logic [AcqLinks-1:0] ctl_fence_rise;
  logic [AcqLinks-1:0] ctl_clear_start;
  logic [AcqLinks-1:0] ctl_clear_end;
  logic [1:0] ctl_pe_fence;

  crn_acq_in_contain_prop u_acq_contain (
      .clk_i        (clk),
      .link_valid_i (acq_link_valid),
      .link_data_i  (acq_link_data),
      .link_side_i  (acq_link_side),
      .resp_ready_i (acq_resp_ready),
      .event_ready_i(acq_event_ready),
      .pace_grant_i (acq_pace_grant),
      .bulk_ready_i (acq_bulk_ready),
      .bar_pop_i    (acq_bar_pop),
      .bar_free_i   (acq_bar_free),
      .contain_pop_i(acq_contain_pop),
      .fence_rise_i (acq_fence_rise),
      .clear_start_i(acq_clear_start),
      .clear_end_i  (acq_clear_end)
  );

  crn_xbar_pe_contain_prop u_pe_contain (
      .clk_i           (clk),
      .ctx_i           (pe_ctx),
      .cal_valid_i     (pe_cal_valid),
      .cal_ctx_i       (pe_cal_ctx),
      .pkt_ready_i     (pe_pkt_ready),
      .pkt_port_i      (pe_pkt_port),
      .pkt_len_i       (pe_pkt_len),
      .backlog_i       (pe_backlog),
      .beat_valid_i    (pe_beat_valid),
      .beat_data_i     (pe_beat_data),
      .abort_i         (pe_abort),
      .gap_valid_i     (pe_gap_valid),
      .gap_seq_i       (pe_gap_seq),
      .msg_valid_i     (pe_msg_valid),
      .msg_i           (pe_msg),
      .engine_pulse_i  (pe_engine_pulse),
      .engine_free_i   (pe_engine_free),
      .engine_entries_i(pe_engine_entries),
      .fence_rise_i    (pe_fence_rise),
      .clear_start_i   (pe_clear_start),
      .clear_end_i     (pe_clear_end)
  );

  crn_ctl_net_contain_prop u_ctl_contain (
      .clk_i             (clk),
      .resp_valid_i      (ctl_resp_valid),
      .resp_msg_i        (ctl_resp_msg),
      .event_valid_i     (ctl_event_valid),
      .event_msg_i       (ctl_event_msg),
      .pace_req_i        (ctl_pace_req),
      .host_req_valid_i  (ctl_in_valid[0]),
      .host_req_msg_i    (ctl_in_msg[0]),
      .order_valid_i     (ctl_in_valid[1]),
      .order_msg_i       (ctl_in_msg[1]),
      .contain_valid_i   (ctl_in_valid[2]),
      .contain_msg_i     (ctl_in_msg[2]),
      .pe_ctl_ready_i    (ctl_pe_ready),
      .host_event_ready_i(ctl_host_event_ready),
      .trig_valid_i      (ctl_trig_valid),
      .trig_event_i      (ctl_trig_event),
      .sw_cfg_i          (ctl_sw_cfg),
      .module_pulse_i    (ctl_module_pulse),
      .module_free_i     (ctl_module_free),
      .module_entries_i  (ctl_module_entries),
      .fence_rise_i      (ctl_fence_rise),
      .clear_start_i     (ctl_clear_start),
      .clear_end_i       (ctl_clear_end),
      .pe_fence_i        (ctl_pe_fence)
  );

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  task automatic draw();
    for (int s = 0; s < Streams; s++) begin
      order_accept[s] = chance(20);
      order_bar_new[s] = chance(20);
      order_bar_flush[s] = chance(50);
      order_bar_source[s] = 2'($urandom);
      order_bar_tag[s] = 6'($urandom);
      order_bar_covered[s] = u_order.accepted_q[s] - BeatBits'($urandom_range(0, 3));
      order_arm[s] = chance(2);
      order_msg_room[s] = chance(80);
      order_stream_fence[s] = chance(2);
      order_watch[s] = chance(30);
      // issue positions near the stream's accepted count, which the harness bounds
      for (int port = 0; port < Ports; port++) begin
        order_owes_pick[s][port] = chance(50);
        order_issue_pick[s][port] = u_order.accepted_q[s] - BeatBits'($urandom_range(0, 6));
      end
    end
    for (int slot = 0; slot < OrderSlots; slot++) begin
      order_slot_set[slot] = chance(5);
      order_slot_valid[slot] = chance(80);
      order_slot_stream[slot] = 1'($urandom);
      order_form[slot] = chance(40);
      order_form_long[slot] = chance(50);
      order_ack[slot] = chance(30);
      order_ack_error[slot] = chance(15);
    end
    order_msg_ready = chance(80);

    rings_accept = chance(20);
    rings_bar_new = chance(20);
    rings_bar_flush = chance(50);
    rings_bar_source = 2'($urandom);
    rings_bar_tag = 6'($urandom);
    rings_bar_covered = u_rings.accepted_q - BeatBits'($urandom_range(0, 3));
    rings_arm = chance(2);
    rings_msg_ready = chance(80);
    rings_msg_room = chance(80);
    rings_stream_fence = chance(2);
    rings_watch = chance(30);
    // a change that keeps the ring set may wait from the second cycle on
    rings_entry_pending = u_rings.second_q && chance(10);
    for (int r = 0; r < 2; r++) begin
      rings_form[r] = chance(40);
      rings_form_long[r] = chance(50);
      rings_ack[r] = chance(30);
      rings_ack_error[r] = chance(10);
      rings_remove[r] = chance(1);
      rings_remove_end[r] = u_rings.ring_issued_q[r] + BeatBits'($urandom_range(0, 4));
      rings_lose[r] = chance(1);
      rings_lose_fence[r] = chance(50);
      rings_free[r] = chance(5);
      rings_owes_pick[r] = chance(30);
      rings_issue_pick[r] = u_rings.ring_issued_q[r] - BeatBits'($urandom_range(0, 6));
    end

    // Ring changes: the harness takes a change only where its rules allow it, so the draws aim
    // near the counts it accepts. A hand-over beat lies up to two below the accepted count.
    changes_accept = chance(20);
    changes_bar_new = chance(20);
    changes_bar_flush = chance(50);
    changes_bar_source = 2'($urandom);
    changes_bar_tag = 6'($urandom);
    changes_bar_covered = u_changes.accepted_q - BeatBits'($urandom_range(0, 3));
    changes_arm = chance(3);
    changes_msg_ready = chance(80);
    changes_msg_room = chance(80);
    changes_stream_fence = chance(2);
    changes_watch = chance(30);
    changes_entry_pending = u_changes.second_q && chance(10);
    for (int r = 0; r < 2; r++) begin
      changes_form[r] = chance(40);
      changes_form_long[r] = chance(50);
      changes_ack[r] = chance(30);
      changes_ack_error[r] = chance(10);
      changes_remove[r] = chance(6);
      changes_remove_end[r] = u_changes.ring_issued_q[r] + BeatBits'($urandom_range(0, 4));
      changes_add[r] = chance(5);
      changes_add_start[r] = u_changes.accepted_q - BeatBits'($urandom_range(0, 2));
      changes_add_context[r] = chance(50);
      changes_lose[r] = chance(1);
      changes_lose_fence[r] = chance(50);
      changes_free[r] = chance(5);
      changes_up[r] = chance(5);
      changes_leave[r] = chance(20);
      changes_owes_pick[r] = chance(30);
      changes_issue_pick[r] = u_changes.ring_issued_q[r] - BeatBits'($urandom_range(0, 6));
    end

    seg_wr = chance(60);
    seg_wr_first = chance(15);
    seg_rollback = chance(3);
    seg_pe_read = chance(20);
    seg_pe_addr = (SegPtrBits - 1)'($urandom);
    seg_watch = chance(30);
    seg_watch_offset = 5'($urandom_range(0, 3));
    for (int r = 0; r < 2; r++) begin
      // each ring in turn holds its descriptors for a while with few issues
      seg_issue[r] = chance(((cycle / 300) % 2 == r) ? 3 : 40);
      seg_issue_beats[r] = 5'($urandom_range(1, 4));
      seg_take[r] = chance(10);
      seg_take_ptr[r] = chance(50) ? u_segbuf.write_q :
          SegPtrBits'(u_segbuf.issue_q[r] + SegPtrBits'($urandom_range(0, 6)));
      // the harness's positions are unknown before its first reset
      if ($isunknown(seg_take_ptr[r])) seg_take_ptr[r] = '0;
      seg_hold[r] = chance(90);
      seg_lost[r] = chance(1);
      seg_wdat_ready[r] = chance(r == 0 ? 70 : 30);
    end

    for (int r = 0; r < Reqs; r++) begin
      tags_req_new[r]   = chance(40);
      tags_req_write[r] = chance(50);
      tags_req_port[r]  = 2'($urandom);
      tags_req_step[r]  = chance(1);
    end
    for (int m = 0; m < Ports; m++) begin
      tags_rd_valid[m] = chance(40);
      tags_rd_id[m] = chance(90) ? 8'($urandom_range(0, 3)) : 8'($urandom);
      tags_rd_last[m] = chance(50);
      tags_rd_resp[m] = 2'($urandom);
      tags_wr_valid[m] = chance(30);
      tags_wr_id[m] = chance(90) ? 8'($urandom_range(0, 3)) : 8'($urandom);
      tags_wr_resp[m] = 2'($urandom);
      tags_issue[m] = chance(40);
      tags_issue_tag[m] = 6'($urandom_range(0, 3));
      tags_issue_len[m] = 4'($urandom_range(0, 3));
      tags_issue_drop[m] = chance(5);
      tags_mem_step[m] = chance(1);
    end

    rob_alloc = chance(30);
    rob_alloc_id = 2'($urandom);
    rob_alloc_port = 2'($urandom_range(0, Ports - 1));
    rob_alloc_long = chance(50);
    rob_alloc_last = chance(50);
    rob_alloc_err = chance(10) ? 2'($urandom) : 2'b00;
    rob_mark = chance(20);
    rob_mark_later = chance(30);
    for (int m = 0; m < Ports; m++) begin
      rob_beat[m] = chance(60);
      rob_beat_slot[m] = RobSlotBits'($urandom_range(0, RobSlots - 1));
    end
    rob_r_ready = chance(70);

    wcmd_chunk_new = chance(50);
    wcmd_chunk_id = 1'($urandom);
    wcmd_chunk_port = 2'($urandom_range(0, Ports - 1));
    wcmd_chunk_page = chance(20);
    wcmd_chunk_beat = 2'($urandom);
    wcmd_chunk_long = chance(50);
    wcmd_chunk_two = chance(30);
    wcmd_chunk_err = chance(5);
    wcmd_done = chance(60);
    wcmd_gnt = chance(60);
    wcmd_gnt_tag = 2'($urandom);
    wcmd_cmd_ready = chance(70);
    for (int m = 0; m < Ports; m++) begin
      wcmd_bresp[m] = chance(30);
      wcmd_bresp_tag[m] = 2'($urandom);
    end
    wcmd_b_ready = chance(70);
    // acquisition link: any flit, mostly well formed, a bulk beat leaves only when no barrier
    // is due, and a barrier only when due
    acq_link_valid = chance(60);
    acq_link_data = {16{$urandom}};
    acq_link_side = crn_pkg::crn_acq_side_t'($urandom);
    acq_link_side.ctl = chance(40);
    acq_link_side.mark = chance(5);
    if (acq_link_side.ctl) begin
      acq_link_side.cls =
          crn_pkg::crn_ctl_class_e'(chance(90) ? $urandom_range(1, 4) : $urandom_range(0, 7));
      acq_link_side.first = chance(95);
      acq_link_side.last = chance(95);
      acq_link_data[crn_pkg::MsgBits-1-:6] = acq_opcode(acq_link_side.cls);
    end else begin
      acq_link_side.cls   = crn_pkg::crn_ctl_class_e'(chance(95) ? 0 : $urandom_range(1, 7));
      acq_link_side.first = chance(30);
      acq_link_side.last  = chance(30);
    end
    acq_resp_ready = chance(70);
    acq_event_ready = 3'($urandom);
    acq_pace_grant = 4'($urandom);
    // the first draw comes before the reset, while the due flag is still unknown
    acq_bulk_ready = chance(60) && (u_acq_contain.dut.bar_due_o === 1'b0);
    acq_bar_pop = chance(50) && (u_acq_contain.dut.bar_due_o === 1'b1);
    acq_bar_free = chance(30);
    acq_contain_pop = chance(50);
    acq_fence_rise = chance(1);
    acq_clear_start = chance(10);
    acq_clear_end = chance(20);

    // processing link: the network's message is held until taken
    for (int c = 0; c < 2; c++) begin
      pe_ctx[c] = crn_pkg::crn_circ_ctx_t'($urandom);
      pe_ctx[c].valid = chance(90);
      pe_ctx[c].retiring = 1'b0;
    end
    pe_cal_valid = chance(50);
    pe_cal_ctx   = 1'($urandom);
    for (int s = 0; s < PeStreams; s++) begin
      pe_pkt_ready[s] = chance(50);
      pe_pkt_port[s] = chance(70) ? 1'b0 : 1'b1;
      pe_pkt_len[s] = 5'($urandom_range(1, crn_pkg::MaxBurstBeats));
      pe_backlog[s] = 9'($urandom);
      pe_beat_valid[s] = chance(70);
      pe_beat_data[s] = {16{$urandom}};
      pe_abort[s] = chance(2);
      pe_gap_valid[s] = chance(5);
      pe_gap_seq[s] = crn_pkg::PayloadBits'($urandom);
    end
    if (!pe_msg_waits) begin
      pe_msg_valid = chance(PeMsgPercent);
      pe_msg = crn_pkg::crn_ctl_msg_t'({$urandom, $urandom});
    end
    pe_engine_pulse = 2'($urandom);
    pe_engine_free = {chance(40), chance(40)};
    pe_engine_entries = {5'($urandom_range(0, 18)), 5'($urandom_range(0, 18))};
    pe_fence_rise = chance(1);
    pe_clear_start = chance(10);
    pe_clear_end = chance(20);

    // control links: the three sources hold a message for a known node until it is taken
    for (int a = 0; a < AcqLinks; a++) begin
      ctl_resp_valid[a] = chance(10);
      ctl_resp_msg[a]   = crn_pkg::crn_ctl_msg_t'({$urandom, $urandom});
      for (int k = 0; k < 3; k++) begin
        ctl_event_valid[a][k] = chance(10);
        ctl_event_msg[a][k]   = crn_pkg::crn_ctl_msg_t'({$urandom, $urandom});
      end
      ctl_pace_req[a] = 4'($urandom);
      ctl_module_pulse[a] = chance(50);
      ctl_module_free[a] = chance(40);
      ctl_module_entries[a] = 8'(chance(90) ? $urandom_range(0, 12) : $urandom);
      ctl_fence_rise[a] = chance(1);
      ctl_clear_start[a] = chance(10);
      ctl_clear_end[a] = chance(20);
    end
    for (int x = 0; x < 3; x++) begin
      if (!ctl_in_waits[x]) begin
        ctl_in_valid[x] = chance(40);
        ctl_in_msg[x] = crn_pkg::crn_ctl_msg_t'({$urandom, $urandom});
        ctl_in_msg[x].dst = crn_pkg::NodeBits'($urandom_range(0, 9));
      end
    end
    ctl_pe_ready = 2'($urandom);
    ctl_host_event_ready = chance(70);
    ctl_trig_valid = chance(3);
    ctl_trig_event = crn_pkg::MsgBits'({$urandom, $urandom});
    ctl_pe_fence = {chance(2), chance(2)};
  endtask

  // the opcode of a class, and now and then a wrong one
  function automatic logic [5:0] acq_opcode(crn_pkg::crn_ctl_class_e cls);
    if (chance(10)) return 6'($urandom);
    case (cls)
      crn_pkg::ClsResp: return chance(50) ? crn_pkg::OpRegReadResp : crn_pkg::OpRegWriteResp;
      crn_pkg::ClsBarrier: return chance(50) ? crn_pkg::OpStop : crn_pkg::OpFlush;
      default: return crn_pkg::OpEvent;
    endcase
  endfunction

  // a message not taken at an edge is held into the next cycle
  always @(negedge clk) begin
    pe_msg_waits <= pe_msg_valid && !u_pe_contain.dut.msg_ready_o;
    ctl_in_waits <= ctl_in_valid & ~{u_ctl_contain.dut.contain_ready_o,
                                     u_ctl_contain.dut.order_ready_o,
                                     u_ctl_contain.dut.host_req_ready_o};
  end

  // containments that the harnesses went through, and cycles after one with the full count back
  int acq_bring_ups;
  int acq_full_after;
  int pe_bring_ups;
  int pe_full_after;
  int ctl_bring_ups;
  int ctl_full_after;

  always @(posedge clk) begin
    if (u_acq_contain.rst_ni) begin
      acq_bring_ups += int'(u_acq_contain.clear && acq_clear_end);
      for (int index = 0; index < 5; index++) begin
        acq_full_after += int'((acq_bring_ups != 0) && !u_acq_contain.fence &&
                               !u_acq_contain.taken_q[index] &&
                               (u_acq_contain.stored[index] == 0) &&
                               (u_acq_contain.owed[index] == 0));
      end
      pe_bring_ups += int'(u_pe_contain.clear && pe_clear_end);
      for (int lane = 0; lane < 2; lane++) begin
        pe_full_after += int'((pe_bring_ups != 0) && !u_pe_contain.fence &&
                              !u_pe_contain.arrive[lane] && (u_pe_contain.entries[lane] == 0) &&
                              (u_pe_contain.owed[lane] == 0) &&
                              (u_pe_contain.advertised[lane] != 0));
      end
      for (int a = 0; a < AcqLinks; a++) begin
        ctl_bring_ups += int'(u_ctl_contain.clear[a] && ctl_clear_end[a]);
        ctl_full_after += int'((ctl_bring_ups != 0) && !u_ctl_contain.fence[a] &&
                               !u_ctl_contain.arrive[a] && (u_ctl_contain.entries[a] == 0) &&
                               (u_ctl_contain.owed[a] == 0) &&
                               (u_ctl_contain.advertised[a] != 0));
      end
    end
  end

  // the watched beat of each stream for the next run of the ordering harness
  task automatic pick_order_beats();
    for (int s = 0; s < Streams; s++) begin
      u_order.watched_beat[s] = BeatBits'($urandom_range(0, 40));
    end
    u_rings.watched_beat   = BeatBits'($urandom_range(0, 40));
    u_changes.watched_beat = BeatBits'($urandom_range(0, 40));
  endtask

  // events that the harness checks, so that a run that checked nothing fails
  int order_done;
  int order_done_error;
  int tags_freed;
  int tags_write_done;
  int rob_marked;
  int wcmd_held;
  int rings_done;
  int rings_lost_error;
  int seg_watched;
  int seg_full;
  int seg_filler;
  int seg_watched_lost;
  int changes_done;
  int changes_lost_error;
  int changes_takeovers;
  int changes_readds;
  int changes_teardowns;
  int changes_arm_drops;
  logic [1:0] changes_up_seen;

  // ring changes that the harness took, counted at the edge that takes them
  always @(posedge clk) begin
    if (u_changes.rst_ni) begin
      changes_done += int'(u_changes.watched_done);
      changes_lost_error += int'(u_changes.watched_done && (u_changes.covered_lost != '0) &&
                                 u_changes.done_error);
      changes_teardowns += int'((u_changes.in_force == '0) && (u_changes.lose != '0));
      changes_arm_drops += int'(u_changes.arm && (u_changes.loss_live_q != '0) &&
                                (u_changes.merge_wait != '0));
      for (int r = 0; r < 2; r++) begin
        changes_takeovers += int'(u_changes.add[r] && u_changes.valid_q[r] &&
                                  !u_changes.drained[r]);
        changes_readds += int'(u_changes.add[r] && changes_up_seen[r]);
        if (u_changes.up[r]) begin
          changes_up_seen[r] <= 1'b1;
        end else if (u_changes.add[r]) begin
          changes_up_seen[r] <= 1'b0;
        end
      end
    end else begin
      changes_up_seen <= '0;
    end
  end

  always @(posedge clk) begin
    if (u_rings.rst_ni) begin
      rings_done += int'(u_rings.watched_done);
      rings_lost_error += int'(u_rings.watched_done && (u_rings.covered_lost != '0) &&
                               u_rings.done_error);
    end
    if (u_segbuf.rst_ni) begin
      seg_watched += int'(u_segbuf.watched_here);
      seg_full += int'(seg_wr && !u_segbuf.space);
      seg_filler += int'(u_segbuf.dut.fill != '0);
      seg_watched_lost += int'(u_segbuf.watched_here && u_segbuf.watched_gone_q);
    end
    if (u_order.rst_ni) begin
      for (int s = 0; s < Streams; s++) begin
        order_done += int'(u_order.watched_done[s]);
        order_done_error += int'(u_order.watched_done[s] && u_order.done_error[s]);
      end
      tags_freed += int'(u_tags.freed);
      tags_write_done += int'(u_tags.write_done_own);
      rob_marked += int'(u_rob.out_later);
      wcmd_held += int'(u_wcmd.dut.grant_valid && u_wcmd.dut.hazard);
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    order_done = 0;
    order_done_error = 0;
    tags_freed = 0;
    tags_write_done = 0;
    rob_marked = 0;
    wcmd_held = 0;
    rings_done = 0;
    rings_lost_error = 0;
    seg_watched = 0;
    seg_full = 0;
    seg_filler = 0;
    seg_watched_lost = 0;
    changes_done = 0;
    changes_lost_error = 0;
    changes_takeovers = 0;
    changes_readds = 0;
    changes_teardowns = 0;
    changes_arm_drops = 0;
    u_segbuf.watched_ring = 1'($urandom);

    // the entries of the engine and the modules after the reset, which a proof leaves free
    for (int lane = 0; lane < 2; lane++) begin
      u_pe_contain.u_engine.advertised[lane] = 8'($urandom_range(0, 16));
    end
    for (int a = 0; a < AcqLinks; a++) begin
      u_ctl_contain.u_module.advertised[a] = 10'($urandom_range(0, 12));
    end
    ctl_sw_cfg = '0;
    for (int b = 0; b < crn_pkg::BucketSources; b++) begin
      ctl_sw_cfg.bucket_interval[b] = 8'd2;
      ctl_sw_cfg.bucket_depth[b] = 4'd4;
    end
    pe_msg_waits   = 1'b0;
    ctl_in_waits   = '0;
    acq_bring_ups  = 0;
    acq_full_after = 0;
    pe_bring_ups   = 0;
    pe_full_after  = 0;
    ctl_bring_ups  = 0;
    ctl_full_after = 0;

    // the watched tag and id, which a proof leaves to the solver
    u_tags.watched = 2'($urandom);
    pick_order_beats();
    u_rob.watched = 2'($urandom);
    draw();
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      #1 draw();
      // the ordering harness runs out of sequence numbers, so it is reset for a fresh run
      if (cycle % OrderRunCycles == OrderRunCycles - 1) begin
        @(negedge clk);
        force u_order.rst_ni = 1'b0;
        force u_rings.rst_ni = 1'b0;
        force u_changes.rst_ni = 1'b0;
        rings_entry_pending   = 1'b0;
        changes_entry_pending = 1'b0;
        pick_order_beats();
        // the other harnesses keep running, so the reset cycle gets its own draw
        @(posedge clk);
        #1 draw();
        rings_entry_pending   = 1'b0;
        changes_entry_pending = 1'b0;
        @(negedge clk);
        release u_order.rst_ni;
        release u_rings.rst_ni;
        release u_changes.rst_ni;
      end
    end

    $display("tb_crn_formal_props: %0d watched completions (%0d with error)", order_done,
             order_done_error);
    $display("tb_crn_formal_props: %0d frees of tag %0d (%0d by write response)", tags_freed,
             u_tags.watched, tags_write_done);
    $display("tb_crn_formal_props: %0d beats of a later tracked burst of id %0d", rob_marked,
             u_rob.watched);
    $display("tb_crn_formal_props: %0d cycles a write waited for an overlapping one", wcmd_held);
    $display("tb_crn_formal_props: %0d, %0d and %0d bring-ups of the acquisition, processing %s",
             acq_bring_ups, pe_bring_ups, ctl_bring_ups, "and control links");
    $display("tb_crn_formal_props: %0d, %0d and %0d cycles after one with the full count back",
             acq_full_after, pe_full_after, ctl_full_after);
    $display("tb_crn_formal_props: %0d watched completions with two rings (%0d after a lost write)",
             rings_done, rings_lost_error);
    $display("tb_crn_formal_props: %0d watched beats of ring %0d delivered, %0d writes held back",
             seg_watched, u_segbuf.watched_ring, seg_full);
    $display("tb_crn_formal_props: %0d filler beats of lost rings, %0d of them watched", seg_filler,
             seg_watched_lost);
    $display(
        "tb_crn_formal_props: %0d watched completions with ring changes (%0d after a lost write)",
        changes_done, changes_lost_error);
    $display("tb_crn_formal_props: %0d takeovers, %0d rings added again, %0d teardowns, %0d %s",
             changes_takeovers, changes_readds, changes_teardowns, changes_arm_drops,
             "arms that dropped a loss");
    if (order_done < 50 || order_done_error == 0 || tags_freed < 20 || tags_write_done == 0 ||
        rob_marked == 0 || wcmd_held == 0 || acq_bring_ups < 20 || pe_bring_ups < 20 ||
        ctl_bring_ups < 100 || acq_full_after == 0 || pe_full_after == 0 ||
        ctl_full_after == 0 || rings_done < 50 || rings_lost_error == 0 || seg_watched < 50 ||
        seg_full == 0 || seg_filler == 0 || seg_watched_lost == 0 || changes_done < 50 ||
        changes_lost_error == 0 || changes_takeovers == 0 || changes_readds == 0 ||
        changes_teardowns == 0 || changes_arm_drops == 0) begin
      $fatal(1, "tb_crn_formal_props: the checked events were not reached");
    end
    $display("TEST PASSED crn_formal_props seed=%0d", seed);
    $finish;
  end

endmodule
