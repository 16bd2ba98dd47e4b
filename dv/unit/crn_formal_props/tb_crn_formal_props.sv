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
  logic [Ports-1:0][4:0] rob_beat_slot;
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
  logic rings_watch;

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
      .watch_i       (order_watch)
  );

  crn_order_rings_prop #(
      .BeatBits(BeatBits)
  ) u_rings (
      .clk_i         (clk),
      .accept_i      (rings_accept),
      .bar_new_i     (rings_bar_new),
      .bar_flush_i   (rings_bar_flush),
      .bar_source_i  (rings_bar_source),
      .bar_tag_i     (rings_bar_tag),
      .bar_covered_i (rings_bar_covered),
      .arm_i         (rings_arm),
      .form_i        (rings_form),
      .form_long_i   (rings_form_long),
      .ack_i         (rings_ack),
      .ack_error_i   (rings_ack_error),
      .remove_i      (rings_remove),
      .remove_end_i  (rings_remove_end),
      .lose_i        (rings_lose),
      .lose_fence_i  (rings_lose_fence),
      .free_i        (rings_free),
      .msg_ready_i   (rings_msg_ready),
      .msg_room_i    (rings_msg_room),
      .stream_fence_i(rings_stream_fence),
      .watch_i       (rings_watch)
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

  crn_req_br_rob_prop u_rob (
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
      rob_beat_slot[m] = 5'($urandom_range(0, 3));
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
  endtask

  // the watched beat of each stream for the next run of the ordering harness
  task automatic pick_order_beats();
    for (int s = 0; s < Streams; s++) begin
      u_order.watched_beat[s] = BeatBits'($urandom_range(0, 40));
    end
    u_rings.watched_beat = BeatBits'($urandom_range(0, 40));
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

  always @(posedge clk) begin
    if (u_rings.rst_ni) begin
      rings_done += int'(u_rings.watched_done);
      rings_lost_error += int'(u_rings.watched_done && (u_rings.covered_lost != '0) &&
                               u_rings.done_error);
    end
    if (u_segbuf.rst_ni) begin
      seg_watched += int'(u_segbuf.watched_here);
      seg_full += int'(seg_wr && !u_segbuf.space);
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
    u_segbuf.watched_ring = 1'($urandom);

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
        pick_order_beats();
        @(negedge clk);
        release u_order.rst_ni;
        release u_rings.rst_ni;
      end
    end

    $display("tb_crn_formal_props: %0d watched completions (%0d with error)", order_done,
             order_done_error);
    $display("tb_crn_formal_props: %0d frees of tag %0d (%0d by write response)", tags_freed,
             u_tags.watched, tags_write_done);
    $display("tb_crn_formal_props: %0d beats of a later tracked burst of id %0d", rob_marked,
             u_rob.watched);
    $display("tb_crn_formal_props: %0d cycles a write waited for an overlapping one", wcmd_held);
    $display("tb_crn_formal_props: %0d watched completions with two rings (%0d after a lost write)",
             rings_done, rings_lost_error);
    $display("tb_crn_formal_props: %0d watched beats of ring %0d delivered, %0d writes held back",
             seg_watched, u_segbuf.watched_ring, seg_full);
    if (order_done < 50 || order_done_error == 0 || tags_freed < 20 || tags_write_done == 0 ||
        rob_marked == 0 || wcmd_held == 0 || rings_done < 50 || rings_lost_error == 0 ||
        seg_watched < 50 || seg_full == 0) begin
      $fatal(1, "tb_crn_formal_props: the checked events were not reached");
    end
    $display("TEST PASSED crn_formal_props seed=%0d", seed);
    $finish;
  end

endmodule
