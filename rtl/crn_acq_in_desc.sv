module crn_acq_in_desc #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    localparam int unsigned Rings = Cfg.mem_ports,
    localparam int unsigned SegBeatBits = $clog2(crn_pkg::SegmentBeats),
    localparam int unsigned SegAddrBits = crn_pkg::LocalAddrBits - SegBeatBits - 6,
    localparam int unsigned PtrBits = $clog2(Cfg.seg_buf_beats) + 1,
    localparam int unsigned IssueBits = 5,
    localparam int unsigned BacklogBits = crn_pkg::crn_backlog_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                         push_i,
    input  logic                                         push_gap_i,
    input  logic [crn_pkg::SeqBits-1:0]                  push_seq_i,
    input  logic [           Rings-1:0]                  push_set_i,
    input  logic                                         push_ordered_i,
    input  logic [           Rings-1:0][SegAddrBits-1:0] push_seg_i,
    input  logic [     SegBeatBits-1:0]                  push_beat_i,
    input  logic                                         ring_set_i,
    input  logic [           Rings-1:0]                  live_i,
    input  logic                                         to_gap_i,
    output logic                                         to_gap_merge_o,
    input  logic                                         close_tail_i,
    input  logic                                         close_gap_i,
    input  logic [crn_pkg::SeqBits-1:0]                  accepted_i,
    output logic                                         full_o,
    output logic                                         tail_open_gap_o,
    output logic                                         tail_open_data_o,

    output logic               [           Rings-1:0]                       desc_valid_o,
    output crn_pkg::crn_desc_t [           Rings-1:0]                       desc_o,
    input  logic               [           Rings-1:0]                       issue_i,
    input  logic               [           Rings-1:0][       IssueBits-1:0] issue_beats_i,
    output logic               [           Rings-1:0][     BacklogBits-1:0] backlog_o,
    output logic               [           Rings-1:0][crn_pkg::SeqBits-1:0] ring_issued_o,
    output logic               [crn_pkg::SeqBits-1:0]                       issued_seq_o,
    output crn_pkg::crn_ring_issue_t [     Rings-1:0]                       ring_issue_o,
    output logic               [           Rings-1:0]                       hold_o,
    input  logic               [           Rings-1:0]                       lost_i,

    input  logic [PtrBits-1:0]                write_ptr_i,
    input  logic                              seg_room_i,
    input  logic [  Rings-1:0][  PtrBits-1:0] issue_ptr_i,
    input  logic [  Rings-1:0]                unread_i,
    output logic [  Rings-1:0]                data_issue_o,
    output logic [  Rings-1:0][IssueBits-1:0] data_beats_o,
    output logic [  Rings-1:0]                take_o,
    output logic [  Rings-1:0][  PtrBits-1:0] take_ptr_o
);

  import crn_pkg::*;

  // One entry more than the 16 segments and runs of a single ring, for the run that a hand-over
  // opens. A single-ring stream keeps the limit of 16.
  localparam int unsigned Depth = 17;
  localparam int unsigned IndexBits = $clog2(Depth);
  localparam int unsigned Slots = 1 << IndexBits;
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned RemainBits = SegBeatBits + 1;

  function automatic logic [IndexBits-1:0] wrap_add(logic [IndexBits-1:0] base,
                                                    logic [CountBits-1:0] offset);
    logic [IndexBits:0] sum;
    sum = (IndexBits + 1)'(base) + (IndexBits + 1)'(offset);
    return (sum >= (IndexBits + 1)'(Depth)) ? IndexBits'(sum - (IndexBits + 1)'(Depth)) :
        IndexBits'(sum);
  endfunction

  function automatic logic [IndexBits-1:0] wrap_inc(logic [IndexBits-1:0] index);
    return (index == IndexBits'(Depth - 1)) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [IndexBits-1:0] wrap_dec(logic [IndexBits-1:0] index);
    return (index == '0) ? IndexBits'(Depth - 1) : index - 1'b1;
  endfunction

  // Entries in ring order, the tail staying open while its segment or run grows. An index covers
  // more values than the queue has entries. The flags are kept for every index value, and the
  // wide fields are read through copies that show zero past the last entry, so no read of an
  // index falls outside its array.
  logic [Slots-1:0] gap_q;
  logic [Slots-1:0] ordered_q;
  logic [Slots-1:0] taken_q;
  logic [Depth-1:0][Rings-1:0] set_q;
  logic [Slots-1:0][Rings-1:0] pend_q;
  logic [SeqBits-1:0] seq_q[Depth];
  logic [PtrBits-1:0] ptr_q[Depth];
  logic [SegBeatBits-1:0] beat_q[Depth];
  logic [Rings-1:0][SegAddrBits-1:0] seg_q[Depth];
  logic [SeqBits-1:0] seq_read[Slots];
  logic [PtrBits-1:0] ptr_read[Slots];
  logic [SegBeatBits-1:0] beat_read[Slots];
  logic [Rings-1:0][SegAddrBits-1:0] seg_read[Slots];

  for (genvar slot = 0; slot < Slots; slot++) begin : gen_read
    if (slot < Depth) begin : gen_entry
      assign seq_read[slot]  = seq_q[slot];
      assign ptr_read[slot]  = ptr_q[slot];
      assign beat_read[slot] = beat_q[slot];
      assign seg_read[slot]  = seg_q[slot];
    end else begin : gen_none
      assign seq_read[slot]  = '0;
      assign ptr_read[slot]  = '0;
      assign beat_read[slot] = '0;
      assign seg_read[slot]  = '0;
    end
  end

  logic [IndexBits-1:0] head_q;
  logic [CountBits-1:0] count_q;
  logic tail_closed_q;
  logic tail_barrier_q;
  logic merge_ok_q;

  logic empty;
  logic [IndexBits-1:0] tail;
  logic [IndexBits-1:0] prev;
  logic [IndexBits-1:0] next_slot;

  assign empty = (count_q == '0);
  assign tail = wrap_add(head_q, count_q - 1'b1);
  assign prev = wrap_dec(tail);
  assign next_slot = wrap_add(head_q, count_q);
  assign full_o = count_q >= (ring_set_i ? CountBits'(Depth) : CountBits'(Depth - 1));
  assign tail_open_gap_o = !empty && gap_q[tail] && !tail_closed_q;
  assign tail_open_data_o = !empty && !gap_q[tail] && !tail_closed_q;

  // one reader per ring: its head entry and the sequence number it issues next
  logic [Rings-1:0] has_q;
  logic [Rings-1:0][IndexBits-1:0] rhead_q;
  logic [Rings-1:0][SeqBits-1:0] issued_q;

  logic [Rings-1:0] head_gap;
  logic [Rings-1:0] head_tail;
  logic [Rings-1:0] head_closed;
  logic [Rings-1:0][SeqBits-1:0] head_end;
  logic [Rings-1:0][RemainBits-1:0] head_remain;
  logic [Rings-1:0][SegBeatBits-1:0] head_offset;
  logic [Rings-1:0] head_held;
  logic [Rings-1:0] retire;
  logic [Rings-1:0] turn;
  logic [Rings-1:0] issue;
  logic [Rings-1:0] gap_issue;
  logic [Rings-1:0] data_issue;
  logic [Rings-1:0] finish;

  // A run that only the admission of the next segment closed rejoins that segment if it is cut
  // short. A ring takes such a run as closed only once the segment can no longer be cut, by the
  // rule that holds back the beats of the open segment, because a burst formed from a closed head
  // is issued some cycles later.
  logic run_reopenable;

  assign run_reopenable = merge_ok_q && !seg_room_i;

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      head_gap[ring] = gap_q[rhead_q[ring]];
      head_tail[ring] = (rhead_q[ring] == tail);
      head_closed[ring] = (!head_tail[ring] || tail_closed_q) &&
          !(run_reopenable && head_gap[ring] && (rhead_q[ring] == prev));
      head_end[ring] = head_tail[ring] ? accepted_i : seq_read[wrap_inc(rhead_q[ring])];
      head_remain[ring] = head_end[ring][RemainBits-1:0] - issued_q[ring][RemainBits-1:0];
      head_offset[ring] = issued_q[ring][SegBeatBits-1:0] -
          seq_read[rhead_q[ring]][SegBeatBits-1:0];

      // a ring takes beats of the segment still being filled only while it cannot be cut short
      head_held[ring] = head_tail[ring] && !tail_closed_q && !head_gap[ring] && !seg_room_i;

      // a closed data entry with nothing left is left without an issue
      retire[ring] = has_q[ring] && !head_gap[ring] && head_closed[ring] &&
          (head_remain[ring] == '0);

      // an entry of a single-ring stream waits until it is the oldest, so the ring order holds
      // across a move
      turn[ring] = !ordered_q[rhead_q[ring]] || (rhead_q[ring] == head_q);

      // A burst issued in the cycle of a loss still takes its beats from the buffer, which the
      // lost ring sends to its bridge, but the queue no longer counts it.
      issue[ring] = issue_i[ring] && has_q[ring] && !lost_i[ring];
      gap_issue[ring] = issue[ring] && head_gap[ring];
      data_issue[ring] = issue[ring] && !head_gap[ring];
      data_issue_o[ring] = issue_i[ring] && !head_gap[ring];
      data_beats_o[ring] = issue_beats_i[ring];
      finish[ring] = retire[ring] || gap_issue[ring] || (data_issue[ring] &&
          head_closed[ring] && (head_remain[ring] == RemainBits'(issue_beats_i[ring])));
    end
  end

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      desc_valid_o[ring] = has_q[ring] && !retire[ring] && turn[ring];
      desc_o[ring].gap = head_gap[ring];
      desc_o[ring].closed = head_closed[ring];
      desc_o[ring].port = MemPortBits'(ring);
      desc_o[ring].seq = issued_q[ring];
      desc_o[ring].end_seq = head_held[ring] ? issued_q[ring] : head_end[ring];
      desc_o[ring].addr = head_gap[ring] ?
          {seg_read[rhead_q[ring]][ring], beat_read[rhead_q[ring]], 6'b0} :
          {seg_read[rhead_q[ring]][ring], head_offset[ring], 6'b0};
      backlog_o[ring] = (has_q[ring] && turn[ring]) ?
          BacklogBits'(PtrBits'(write_ptr_i - issue_ptr_i[ring])) : '0;
    end
  end

  assign ring_issued_o = issued_q;

  // The next head of a ring is its oldest pending entry other than the current head. A ring moves
  // on to an entry whose beats do not follow its issued beats only once it has read them all.
  logic [Rings-1:0] cand_any;
  logic [Rings-1:0][IndexBits-1:0] cand;
  logic [Rings-1:0] take_cand;
  logic [Rings-1:0] take_push;
  logic [Rings-1:0][PtrBits-1:0] issue_after;
  logic [Rings-1:0] clean;
  logic [Depth-1:0] at_or_after_head;

  always_comb begin
    for (int unsigned index = 0; index < Depth; index++) begin
      at_or_after_head[index] = (IndexBits'(index) >= head_q);
    end
  end

  logic [Rings-1:0][Depth-1:0] column;
  logic [Rings-1:0][Depth-1:0] pend_column;

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      logic found_late;
      logic found_early;
      logic [IndexBits-1:0] late;
      logic [IndexBits-1:0] early;
      for (int unsigned index = 0; index < Depth; index++) begin
        pend_column[ring][index] = pend_q[index][ring];
        column[ring][index] = pend_q[index][ring] && !(has_q[ring] && (rhead_q[ring] ==
            IndexBits'(index)));
      end
      found_late = 1'b0;
      found_early = 1'b0;
      late = '0;
      early = '0;
      for (int unsigned index = Depth; index > 0; index--) begin
        if (column[ring][index-1] && at_or_after_head[index-1]) begin
          found_late = 1'b1;
          late = IndexBits'(index - 1);
        end
        if (column[ring][index-1]) begin
          found_early = 1'b1;
          early = IndexBits'(index - 1);
        end
      end
      cand_any[ring] = found_late || found_early;
      cand[ring] = found_late ? late : early;
      // a ring with a head holds entries whatever the other bits, so its head is not masked here
      hold_o[ring] = has_q[ring] || (pend_column[ring] != '0);
    end
  end

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      issue_after[ring] = issue_ptr_i[ring] +
          (data_issue_o[ring] ? PtrBits'(issue_beats_i[ring]) : '0);
      clean[ring] = !unread_i[ring] && !data_issue_o[ring];
      take_cand[ring] = (!has_q[ring] || finish[ring]) && cand_any[ring] && !lost_i[ring] &&
          ((ptr_read[cand[ring]] == issue_after[ring]) || clean[ring]);
      take_push[ring] = (!has_q[ring] || finish[ring]) && !cand_any[ring] && !lost_i[ring] &&
          push_i && push_set_i[ring] && ((write_ptr_i == issue_after[ring]) || clean[ring]);
      take_o[ring] = take_cand[ring] || take_push[ring];
      take_ptr_o[ring] = take_cand[ring] ? ptr_read[cand[ring]] : write_ptr_i;
    end
  end

  // Issue position of each ring for the ordering unit. A ring between heads owes from the start of
  // its oldest pending entry, which is registered a cycle ahead because that entry does not change
  // while the ring waits for it. A live ring with nothing pending owes from the next beat accepted.
  logic [Rings-1:0][SeqBits-1:0] next_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q <= '0;
    end else begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        next_seq_q[ring] <= cand_any[ring] ? seq_read[cand[ring]] : push_seq_i;
      end
    end
  end

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      ring_issue_o[ring].owes = live_i[ring] || cand_any[ring] || (has_q[ring] && !retire[ring]);
      if (has_q[ring]) begin
        ring_issue_o[ring].seq = issued_q[ring];
      end else if (cand_any[ring]) begin
        ring_issue_o[ring].seq = next_seq_q[ring];
      end else begin
        ring_issue_o[ring].seq = accepted_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      has_q <= '0;
      rhead_q <= '0;
      issued_q <= '0;
    end else begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (lost_i[ring]) begin
          has_q[ring] <= 1'b0;
        end else if (take_o[ring]) begin
          has_q[ring] <= 1'b1;
          rhead_q[ring] <= take_cand[ring] ? cand[ring] : next_slot;
          issued_q[ring] <= take_cand[ring] ? seq_read[cand[ring]] : push_seq_i;
        end else begin
          if (finish[ring]) begin
            has_q[ring] <= 1'b0;
          end
          if (gap_issue[ring]) begin
            issued_q[ring] <= head_end[ring];
          end else if (data_issue[ring]) begin
            issued_q[ring] <= issued_q[ring] + SeqBits'(issue_beats_i[ring]);
          end
        end
      end
    end
  end

  // the oldest entry leaves once no live ring owes it anything
  logic [Rings-1:0] head_finish;
  logic [Rings-1:0] head_pend_next;
  logic head_done;
  logic pop;
  logic merge;
  logic prev_taking;

  always_comb begin
    prev_taking = 1'b0;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      head_finish[ring] = has_q[ring] && finish[ring] && (rhead_q[ring] == head_q);
      if (gap_issue[ring] && (rhead_q[ring] == prev)) begin
        prev_taking = 1'b1;
      end
    end
  end

  assign head_pend_next = pend_q[head_q] & ~head_finish & ~lost_i;
  assign head_done = (head_q != tail) || tail_closed_q;
  assign pop = !empty && (head_pend_next == '0) && head_done;

  // a segment cut short joins the gap its admission closed, while no ring has issued that gap
  assign to_gap_merge_o = merge_ok_q && (count_q >= CountBits'(2)) && gap_q[prev] &&
      !taken_q[prev] && !prev_taking &&
      !(pop && (head_q == prev));
  assign merge = to_gap_i && to_gap_merge_o;

  // a barrier inside the open segment ends its gap run at a later cut, so the barrier can complete
  logic tail_close;

  assign tail_close = close_tail_i || (close_gap_i && tail_open_gap_o) ||
      (to_gap_i && tail_barrier_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      count_q <= '0;
      gap_q <= '0;
      ordered_q <= '0;
      taken_q <= '0;
      set_q <= '0;
      pend_q <= '0;
      tail_closed_q <= 1'b0;
      tail_barrier_q <= 1'b0;
      merge_ok_q <= 1'b0;
    end else begin
      count_q <= count_q + CountBits'(push_i) - CountBits'(pop) - CountBits'(merge);
      if (pop) begin
        head_q <= wrap_inc(head_q);
      end
      // flags are written at the entries alone, so those of the other index values stay clear
      for (int unsigned index = 0; index < Depth; index++) begin
        for (int unsigned ring = 0; ring < Rings; ring++) begin
          if (lost_i[ring]) begin
            pend_q[index][ring] <= 1'b0;
          end else if (has_q[ring] && finish[ring] && (rhead_q[ring] == IndexBits'(index))) begin
            pend_q[index][ring] <= 1'b0;
          end
          if (gap_issue[ring] && (rhead_q[ring] == IndexBits'(index))) begin
            taken_q[index] <= 1'b1;
          end
        end
        if (tail == IndexBits'(index)) begin
          if (merge) begin
            pend_q[index] <= '0;
          end else if (to_gap_i) begin
            gap_q[index] <= 1'b1;
          end
        end
        if (push_i && (next_slot == IndexBits'(index))) begin
          gap_q[index] <= push_gap_i;
          ordered_q[index] <= push_ordered_i;
          taken_q[index] <= 1'b0;
          pend_q[index] <= push_set_i & ~lost_i;
        end
      end
      if (push_i) begin
        set_q[next_slot] <= push_set_i;
        tail_closed_q <= 1'b0;
      end else if (tail_close) begin
        tail_closed_q <= 1'b1;
      end
      if (push_i) begin
        tail_barrier_q <= 1'b0;
      end else if (close_gap_i && tail_open_data_o) begin
        tail_barrier_q <= 1'b1;
      end

      // mergeable only right after an admission closed an open gap
      if (push_i) begin
        merge_ok_q <= !push_gap_i && tail_open_gap_o;
      end else if (to_gap_i || close_tail_i || close_gap_i || (pop && (head_q == prev))) begin
        merge_ok_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      seq_q[next_slot]  <= push_seq_i;
      ptr_q[next_slot]  <= write_ptr_i;
      beat_q[next_slot] <= push_beat_i;
      seg_q[next_slot]  <= push_seg_i;
    end
  end

  // Issue floor: the oldest entry that a live ring still owes, at the lowest position reached in
  // it. Positions inside one entry differ in the low bits only, so only those are compared, and
  // the floor is one of the registered positions, chosen without an adder. The ordering unit
  // registers it at its input.
  logic [  Rings-1:0] floor_ring;
  logic [  Rings-1:0] floor_started;
  logic [  Rings-1:0] floor_pick;
  logic [SeqBits-1:0] floor_end;
  logic [SeqBits-1:0] floor_issued;

  always_comb begin
    logic [RemainBits-1:0] least;
    least = '1;
    floor_pick = '0;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      logic [RemainBits-1:0] offset;
      floor_ring[ring] = pend_q[head_q][ring];
      floor_started[ring] = floor_ring[ring] && has_q[ring] && (rhead_q[ring] == head_q);
      offset = issued_q[ring][RemainBits-1:0] - seq_read[head_q][RemainBits-1:0];
      if (floor_started[ring] && ((floor_pick == '0) || (offset < least))) begin
        least = offset;
        floor_pick = '0;
        floor_pick[ring] = 1'b1;
      end
    end
    floor_issued = '0;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      floor_issued |= issued_q[ring] & {SeqBits{floor_pick[ring]}};
    end
    floor_end = (head_q == tail) ? accepted_i : seq_read[wrap_inc(head_q)];
    if (empty) begin
      issued_seq_o = accepted_i;
    end else if (floor_ring == '0) begin
      issued_seq_o = floor_end;
    end else if ((floor_ring & ~floor_started) != '0) begin
      issued_seq_o = seq_read[head_q];
    end else begin
      issued_seq_o = floor_issued;
    end
  end

`ifndef SYNTHESIS
  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> count_q < CountBits'(Depth));
  push_starts_at_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> push_seq_i == accepted_i);
  one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {push_i, to_gap_i, close_tail_i}
  ) && !(push_i && close_gap_i));
  // Every hand-over ends the run, so a merge joins entries of one ring set. A ring lost since the
  // run began is left out of the segment's set and no longer pending on the run.
  merge_behind_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge |-> gap_q[prev] && (count_q >= CountBits'(2)) &&
      (((set_q[prev] ^ set_q[tail]) & (pend_q[prev] | pend_q[tail])) == '0));
  to_gap_needs_open_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) to_gap_i |-> tail_open_data_o);
  no_merge_past_barrier :
  assert property (@(posedge clk_i) disable iff (!rst_ni) to_gap_i && tail_barrier_q |-> !merge);
  floor_not_past_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issued_seq_o <= accepted_i);
  count_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Depth);

  for (genvar ring = 0; ring < Rings; ring++) begin : g_ring_checks
    // the beats of a segment given up part way were never issued on any ring
    cut_segment_not_issued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        to_gap_i && has_q[ring] && (rhead_q[ring] == tail) |-> issued_q[ring] == seq_read[tail] &&
        !data_issue_o[ring]);
    merged_entry_not_a_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        merge |-> !(has_q[ring] && (rhead_q[ring] == tail)));
    issue_only_when_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) issue[ring] |-> desc_valid_o[ring]);
    // an issue in the cycle of a loss still finds the head it was made from
    issue_has_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i[ring] |-> has_q[ring]);
    gap_issue_only_when_closed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) gap_issue[ring] |-> head_closed[ring]);
    // a bridge issues a gap some cycles after it has seen it closed, so it stays closed and
    // unchanged until it is issued
    closed_gap_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        desc_valid_o[ring] && desc_o[ring].gap && desc_o[ring].closed && !issue_i[ring] &&
        !lost_i[ring] |=> desc_valid_o[ring] && desc_o[ring].gap && desc_o[ring].closed &&
        $stable(
        desc_o[ring].seq
    ) && $stable(
        desc_o[ring].end_seq
    ));
    data_issue_within_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        data_issue[ring] |-> issue_beats_i[ring] != '0 &&
        32'(issue_beats_i[ring]) <= MaxBurstBeats &&
        64'(issue_beats_i[ring]) <= 64'(desc_o[ring].end_seq - desc_o[ring].seq));
    head_is_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        has_q[ring] |-> pend_q[rhead_q[ring]][ring]);
    gap_head_starts_at_issued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        has_q[ring] && head_gap[ring] |-> seq_read[rhead_q[ring]] == issued_q[ring]);
    data_head_within_segment :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        has_q[ring] && !head_gap[ring] |-> head_remain[ring] <= RemainBits'(SegmentBeats) &&
        issued_q[ring] >= seq_read[rhead_q[ring]]);
    issue_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(issue_i[ring]));
    // a ring that owes beats lies between the stream's issue floor and its accepted count
    ring_issue_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ring_issue_o[ring].owes |-> (ring_issue_o[ring].seq >= issued_seq_o) &&
        (ring_issue_o[ring].seq <= accepted_i));
    // every pending entry of a ring lies at or above its issue position
    for (genvar index = 0; index < Depth; index++) begin : g_pending_above
      pending_at_or_above_issue :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          pend_q[index][ring] && !(has_q[ring] && (rhead_q[ring] == IndexBits'(index))) |->
          seq_read[index] >= ring_issue_o[ring].seq);
    end
  end
`endif

endmodule
