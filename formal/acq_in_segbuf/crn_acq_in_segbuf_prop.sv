module crn_acq_in_segbuf_prop #(
    parameter int unsigned Beats = 8,
    parameter bit Strengthen = 1'b1,
    localparam int unsigned Rings = 2,
    localparam int unsigned PtrBits = $clog2(Beats) + 1,
    localparam int unsigned IndexBits = $clog2(Beats),
    localparam int unsigned IssueBits = 5
) (
    input logic clk_i,

    input logic                                wr_i,
    input logic                                wr_first_i,
    input logic                                rollback_i,
    input logic [    Rings-1:0]                issue_i,
    input logic [    Rings-1:0][IssueBits-1:0] issue_beats_i,
    input logic [    Rings-1:0]                take_i,
    input logic [    Rings-1:0][  PtrBits-1:0] take_ptr_i,
    input logic [    Rings-1:0]                hold_i,
    input logic [    Rings-1:0]                lost_i,
    input logic [    Rings-1:0]                wdat_ready_i,
    input logic                                pe_read_i,
    input logic [IndexBits-1:0]                pe_addr_i,
    input logic                                watch_i,
    input logic [IssueBits-1:0]                watch_offset_i
);

  import crn_pkg::*;

  function automatic crn_cfg_t harness_cfg();
    crn_cfg_t cfg;
    cfg = CrnCfgReduced;
    cfg.mem_ports = Rings;
    cfg.seg_buf_beats = Beats;
    return cfg;
  endfunction

  localparam crn_cfg_t Cfg = harness_cfg();
  localparam int unsigned TagBits = PtrBits + 2;
  localparam int unsigned CountBits = PtrBits + 1;

  // staging FIFO of each ring in the unit, a power of two deep
  localparam int unsigned StageDepth = 4;
  localparam int unsigned StagePtrBits = $clog2(StageDepth);

  // reset in the first cycle only
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  logic space;
  logic seg_room;
  logic [PtrBits-1:0] write_ptr;
  logic [Rings-1:0][PtrBits-1:0] issue_ptr;
  logic [Rings-1:0] unread;
  logic [Rings-1:0] busy;
  logic [Rings-1:0] wdat_valid;
  logic [Rings-1:0][DataBits-1:0] wdat_data;
  logic [Rings-1:0] wdat_last;
  logic pe_free;
  logic [DataBits-1:0] pe_data;

  // the harness's own positions: writes, segment start, and per ring the issue position, the
  // next beat to read, the beats issued and not read, and the beats issued and not delivered
  logic [PtrBits-1:0] write_q;
  logic [PtrBits-1:0] segment_q;
  logic [CountBits-1:0] seg_len_q;
  logic [Rings-1:0][PtrBits-1:0] issue_q;
  logic [Rings-1:0][PtrBits-1:0] read_q;
  logic [Rings-1:0][CountBits-1:0] unread_q;
  logic [Rings-1:0][CountBits:0] owed_q;
  logic [Rings-1:0] claim_q;
  logic [Rings-1:0] gone_q;

  // Each beat is written with a tag, a count of writes that only grows, in its low data bits, and
  // the harness keeps the tag of every entry.
  logic [TagBits-1:0] tag_q;
  logic [Beats-1:0][TagBits-1:0] entry_tag_q;

  // Legal stimulus. A ring that holds from a take on, without a cycle in which it neither holds
  // entries nor has beats to read, keeps its claim on the beats from its read position. Only such
  // a ring holds entries and issues, and only such a ring moves to a beat already written, in a
  // cycle in which it owes. Otherwise a take starts at the write position. No take goes past the
  // start of a segment being cut, and that start is at most a buffer behind the write position.
  // A lost ring (a pulse) gives up its claim at once but still sends the beats it issued, and it
  // is added again by a take only once it has sent them all, as its bridge drains them before
  // the port is brought back.
  logic wr;
  logic rollback;
  logic [Rings-1:0] issue;
  logic [Rings-1:0] take;
  logic [Rings-1:0] jump;
  logic [Rings-1:0][PtrBits-1:0] issue_next;
  logic [Rings-1:0] owes;
  logic [Rings-1:0] pop;
  logic [Rings-1:0] read_grant;
  logic [Rings-1:0] read_step;
  logic rollback_ok;
  logic pe_read;
  logic [Rings-1:0] hold;

  always_comb begin
    hold = hold_i & claim_q;
    rollback_ok = (seg_len_q <= CountBits'(Beats));
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      issue[ring] = issue_i[ring] && hold[ring] && !lost_i[ring] &&
          (issue_beats_i[ring] != '0) &&
          (CountBits'(issue_beats_i[ring]) <= CountBits'(PtrBits'(write_q - issue_q[ring])));
      issue_next[ring] = issue_q[ring] + (issue[ring] ? PtrBits'(issue_beats_i[ring]) : '0);
      owes[ring] = claim_q[ring] && !lost_i[ring] && (hold[ring] || (unread_q[ring] != '0));
      if (claim_q[ring] && (CountBits'(PtrBits'(write_q - issue_next[ring])) <
                            CountBits'(seg_len_q))) begin
        rollback_ok = 1'b0;
      end
    end
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      jump[ring] = (take_ptr_i[ring] != issue_next[ring]);
      take[ring] = take_i[ring] && !lost_i[ring] &&
          (!jump[ring] || (!unread[ring] && !issue[ring])) && (!gone_q[ring] || !busy[ring]) &&
          ((take_ptr_i[ring] == write_q) ||
           (owes[ring] && (PtrBits'(take_ptr_i[ring] - issue_next[ring]) <=
                              PtrBits'(write_q - issue_next[ring]))));
      pop[ring] = wdat_valid[ring] && wdat_ready_i[ring];
      if (take[ring] && (CountBits'(PtrBits'(write_q - take_ptr_i[ring])) <
                         CountBits'(seg_len_q))) begin
        rollback_ok = 1'b0;
      end
    end
    rollback = rollback_i && rollback_ok;
    wr = wr_i && !rollback && space;
    pe_read = pe_read_i && pe_free && !(wr && (pe_addr_i == write_q[IndexBits-1:0]));
  end

  logic [DataBits-1:0] wr_data;

  assign wr_data = DataBits'(tag_q);

  crn_acq_in_segbuf #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_i         (wr),
      .wr_first_i   (wr && wr_first_i),
      .wr_data_i    (wr_data),
      .rollback_i   (rollback),
      .space_o      (space),
      .seg_room_o   (seg_room),
      .write_ptr_o  (write_ptr),
      .issue_i      (issue),
      .issue_beats_i(issue_beats_i),
      .take_i       (take),
      .take_ptr_i   (take_ptr_i),
      .hold_i       (hold),
      .lost_i       (lost_i),
      .issue_ptr_o  (issue_ptr),
      .unread_o     (unread),
      .busy_o       (busy),
      .wdat_valid_o (wdat_valid),
      .wdat_data_o  (wdat_data),
      .wdat_last_o  (wdat_last),
      .wdat_ready_i (wdat_ready_i),
      .pe_free_o    (pe_free),
      .pe_read_i    (pe_read),
      .pe_addr_i    (pe_addr_i),
      .pe_data_o    (pe_data)
  );

  // reads of the buffer for each ring, seen where the ring is granted the read port, and the
  // filler steps of a lost ring, which take no read cycle
  assign read_grant = dut.grant;
  assign read_step  = dut.grant | dut.fill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      segment_q <= '0;
      seg_len_q <= '0;
      tag_q <= '0;
      issue_q <= '0;
      read_q <= '0;
      unread_q <= '0;
      owed_q <= '0;
      claim_q <= '0;
      gone_q <= '0;
    end else begin
      if (rollback) begin
        write_q   <= segment_q;
        seg_len_q <= '0;
      end else if (wr) begin
        write_q <= write_q + 1'b1;
        tag_q   <= tag_q + 1'b1;
        if (wr_first_i) begin
          segment_q <= write_q;
          seg_len_q <= CountBits'(1);
        end else if (seg_len_q <= CountBits'(Beats)) begin
          seg_len_q <= seg_len_q + 1'b1;
        end
      end
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (take[ring] && jump[ring]) begin
          issue_q[ring] <= take_ptr_i[ring];
          read_q[ring]  <= take_ptr_i[ring];
        end else begin
          issue_q[ring] <= issue_next[ring];
          read_q[ring]  <= read_q[ring] + PtrBits'(read_step[ring]);
        end
        unread_q[ring] <= unread_q[ring] +
            (issue[ring] ? CountBits'(issue_beats_i[ring]) : '0) - CountBits'(read_step[ring]);
        owed_q[ring] <= owed_q[ring] +
            (issue[ring] ? (CountBits + 1)'(issue_beats_i[ring]) : '0) -
            (CountBits + 1)'(pop[ring]);
        claim_q[ring] <= !lost_i[ring] && (take[ring] || owes[ring]);
        gone_q[ring] <= (gone_q[ring] || lost_i[ring]) && !take[ring];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr) begin
      entry_tag_q[write_q[IndexBits-1:0]] <= tag_q;
    end
  end

  logic [Beats-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (wr) begin
      written_q[write_q[IndexBits-1:0]] <= 1'b1;
    end
  end

  // One issued beat is watched, on a ring chosen by the solver: the beat at the chosen offset of
  // the burst issued when watch_i is raised. The beats of the ring issued ahead of it and not yet
  // delivered are counted down, and the next beat delivered after them must be it.
  logic watched_ring;
  logic watched_q;
  logic [CountBits:0] ahead_q;
  logic [TagBits-1:0] watched_tag_q;
  logic watched_last_q;
  logic watched_gone_q;
  logic [PtrBits-1:0] watched_pos_q;
  logic watch_start;
  logic watched_pop;
  logic watched_here;
  logic [PtrBits-1:0] watch_pos;

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    watched_ring <= watched_ring;
  end
`endif

  assign watch_pos = issue_q[watched_ring] + PtrBits'(watch_offset_i);
  assign watch_start = watch_i && issue[watched_ring] && (!watched_q || watched_here) &&
      (watch_offset_i < issue_beats_i[watched_ring]);
  assign watched_pop = watched_q && pop[watched_ring];
  assign watched_here = watched_pop && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q <= 1'b0;
      ahead_q <= '0;
      watched_tag_q <= '0;
      watched_last_q <= 1'b0;
      watched_gone_q <= 1'b0;
      watched_pos_q <= '0;
    end else begin
      if (watch_start) begin
        watched_q <= 1'b1;
        ahead_q <= owed_q[watched_ring] - (CountBits + 1)'(pop[watched_ring]) +
            (CountBits + 1)'(watch_offset_i);
        watched_tag_q <= entry_tag_q[watch_pos[IndexBits-1:0]];
        watched_pos_q <= watch_pos;
        watched_last_q <= (watch_offset_i == issue_beats_i[watched_ring] - 1'b1);
        watched_gone_q <= 1'b0;
      end else if (watched_pop) begin
        if (ahead_q == '0) begin
          watched_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
      if (watched_q && lost_i[watched_ring]) begin
        watched_gone_q <= 1'b1;
      end
    end
  end

  // checks
  logic [Rings-1:0] write_safe;
  logic [Rings-1:0] read_in_order;
  logic [Rings-1:0] pop_owed;
  logic [Rings-1:0] fill_lost;
  logic watched_ok;

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      write_safe[ring] = !(wr && owes[ring]) ||
          (CountBits'(PtrBits'(write_q - read_q[ring])) < CountBits'(Beats));
      read_in_order[ring] = !read_grant[ring] ||
          ((unread_q[ring] != '0) && !lost_i[ring] &&
           (dut.read_index == read_q[ring][IndexBits-1:0]));
      pop_owed[ring] = !pop[ring] || (owed_q[ring] != '0);
      fill_lost[ring] = !dut.fill[ring] || gone_q[ring] || lost_i[ring];
    end
    watched_ok = !watched_here ||
        (((TagBits'(wdat_data[watched_ring]) == watched_tag_q) || watched_gone_q) &&
         (wdat_last[watched_ring] == watched_last_q));
  end

  // invariants: the unit's positions agree with the harness's, a claimed ring's beats are within
  // the buffer and hold their tags, and the watched beat carries its tag wherever it is
  logic [Rings-1:0] state_ok;
  logic [Rings-1:0] stage_ok;
  logic state_all;
  logic [CountBits:0] watched_inside;
  logic [CountBits:0] watched_unread;

  always_comb begin
    watched_inside = (CountBits + 1)'(dut.stage_count[watched_ring]) +
        (CountBits + 1)'(dut.pending_q[watched_ring]);
    watched_unread = ahead_q - watched_inside;
  end

  for (genvar ring = 0; ring < Rings; ring++) begin : gen_stage_ok
    always_comb begin
      stage_ok[ring] = (32'(dut.stage_count[ring]) <= StageDepth) &&
          (32'(dut.stage_count[ring]) + 32'(dut.pending_q[ring]) <= StageDepth) &&
          (dut.g_stage[ring].u_stage.gen_flops.write_ptr_q ==
           dut.g_stage[ring].u_stage.gen_flops.read_ptr_q +
           StagePtrBits'(dut.stage_count[ring]));
      if (watched_q && (32'(watched_ring) == ring)) begin
        if (ahead_q < (CountBits + 1)'(dut.stage_count[ring])) begin
          stage_ok[ring] = stage_ok[ring] &&
              ((TagBits'(dut.g_stage[ring].u_stage.gen_flops.data_q[
                    dut.g_stage[ring].u_stage.gen_flops.read_ptr_q + StagePtrBits'(ahead_q)] >> 1) ==
                watched_tag_q) || watched_gone_q) &&
              (dut.g_stage[ring].u_stage.gen_flops.data_q[
                   dut.g_stage[ring].u_stage.gen_flops.read_ptr_q + StagePtrBits'(ahead_q)][0] ==
               watched_last_q);
        end else if ((ahead_q == (CountBits + 1)'(dut.stage_count[ring])) &&
                     dut.pending_q[ring]) begin
          stage_ok[ring] = stage_ok[ring] &&
              ((TagBits'(dut.u_ram.gen_flops.rdata_q) == watched_tag_q) || watched_gone_q) &&
              (dut.read_last_q[ring] == watched_last_q);
        end else begin
          stage_ok[ring] = stage_ok[ring] &&
              (watched_unread < (CountBits + 1)'(unread_q[ring])) &&
              (watched_pos_q == read_q[ring] + PtrBits'(watched_unread)) &&
              ((entry_tag_q[watched_pos_q[IndexBits-1:0]] == watched_tag_q) || watched_gone_q) &&
              (dut.last_q[ring][watched_pos_q[IndexBits-1:0]] == watched_last_q);
        end
      end
    end
  end

  always_comb begin
    state_all = (dut.write_ptr_q == write_q) && (write_ptr == write_q) &&
        (dut.segment_ptr_q == segment_q) &&
        (seg_len_q <= CountBits'(Beats + 1)) &&
        ((seg_len_q > CountBits'(Beats)) ||
         (PtrBits'(write_q - segment_q) == PtrBits'(seg_len_q))) &&
        (!watched_q ||
         ((ahead_q < owed_q[watched_ring]) && (gone_q[watched_ring] == watched_gone_q)));
    for (int unsigned slot = 0; slot < Beats; slot++) begin
      state_all = state_all && (!written_q[slot] ||
                               (TagBits'(dut.u_ram.gen_flops.mem_q[slot]) == entry_tag_q[slot]));
    end
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      state_ok[ring] = (dut.issue_ptr_q[ring] == issue_q[ring]) &&
          (PtrBits'(issue_q[ring] - read_q[ring]) == PtrBits'(unread_q[ring])) &&
          (unread[ring] == (unread_q[ring] != '0)) &&
          (owed_q[ring] == (CountBits + 1)'(unread_q[ring]) +
                           (CountBits + 1)'(dut.stage_count[ring]) +
                           (CountBits + 1)'(dut.pending_q[ring])) &&
          (dut.read_ptr_q[ring] == read_q[ring]) && (unread_q[ring] <= CountBits'(Beats)) &&
          ((unread_q[ring] == '0) || claim_q[ring] || gone_q[ring]) && stage_ok[ring] &&
          (dut.gone_q[ring] == gone_q[ring]) && !(claim_q[ring] && gone_q[ring]) &&
          (!claim_q[ring] ||
           (CountBits'(PtrBits'(write_q - read_q[ring])) <= CountBits'(Beats)) &&
           (CountBits'(PtrBits'(write_q - issue_q[ring])) <=
            CountBits'(PtrBits'(write_q - read_q[ring]))));
      for (int unsigned d = 0; d < Beats; d++) begin
        if (claim_q[ring] && (d < 32'(PtrBits'(write_q - read_q[ring])))) begin
          state_ok[ring] = state_ok[ring] &&
              written_q[IndexBits'(read_q[ring][IndexBits-1:0] + IndexBits'(d))];
        end
        if (claim_q[ring] && (d < 32'(PtrBits'(write_q - issue_q[ring])))) begin
          state_ok[ring] = state_ok[ring] &&
              !dut.last_q[ring][IndexBits'(issue_q[ring][IndexBits-1:0] + IndexBits'(d))];
        end
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        assert (write_safe[ring]);
        assert (read_in_order[ring]);
        assert (pop_owed[ring]);
        assert (fill_lost[ring]);
      end
      assert (watched_ok);
    end
  end

  // the invariants, which a bounded run leaves out to check the properties alone
  always_ff @(posedge clk_i) begin
    if (rst_ni && Strengthen) begin
      assert (state_all);
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        assert (state_ok[ring]);
      end
    end
  end
`else
  for (genvar ring = 0; ring < Rings; ring++) begin : gen_sva
    write_after_live_reads :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_safe[ring]);
    reads_issued_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_in_order[ring]);
    delivers_issued_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_owed[ring]);
    filler_only_when_lost :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fill_lost[ring]);
    segbuf_state_inductive :
    assert property (@(posedge clk_i) disable iff (!rst_ni) state_ok[ring]);
  end

  watched_beat_in_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watched_ok);
  segbuf_positions_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_all);
`endif

endmodule
