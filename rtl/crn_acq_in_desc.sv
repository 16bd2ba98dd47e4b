module crn_acq_in_desc #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    localparam int unsigned BeatAddrBits = crn_pkg::LocalAddrBits - 6,
    localparam int unsigned IssueBits = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                            push_i,
    input  logic                            push_gap_i,
    input  logic [    crn_pkg::SeqBits-1:0] push_seq_i,
    input  logic [crn_pkg::MemPortBits-1:0] push_port_i,
    input  logic [        BeatAddrBits-1:0] push_addr_i,
    input  logic                            to_gap_i,
    output logic                            to_gap_merge_o,
    input  logic                            close_tail_i,
    input  logic                            close_gap_i,
    input  logic [    crn_pkg::SeqBits-1:0] accepted_i,
    output logic                            full_o,
    output logic                            tail_open_gap_o,
    output logic                            tail_open_data_o,

    output logic                                      desc_valid_o,
    output crn_pkg::crn_desc_t                        desc_o,
    input  logic                                      issue_i,
    input  logic               [       IssueBits-1:0] issue_beats_i,
    output logic                                      data_issue_o,
    output logic               [crn_pkg::SeqBits-1:0] issued_seq_o,
    output logic               [   Cfg.mem_ports-1:0] port_busy_o,

    input  logic [Cfg.mem_ports-1:0] port_gone_i,
    output logic                     drop_beat_o
);

  import crn_pkg::*;

  // ring order queue whose tail entry stays open while its segment or gap grows
  localparam int unsigned Depth = 16;
  localparam int unsigned PtrBits = $clog2(Depth);
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned SegBeatBits = $clog2(SegmentBeats);
  localparam int unsigned RemainBits = SegBeatBits + 1;

  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] gap_q;
  logic [Depth-1:0] drop_q;
  logic [MemPortBits-1:0] port_q[Depth];
  logic [SeqBits-1:0] seq_q[Depth];
  logic [BeatAddrBits-1:0] addr_q[Depth];
  logic [PtrBits-1:0] head_q;
  logic [CountBits-1:0] count_q;
  logic tail_closed_q;
  logic tail_barrier_q;
  logic merge_ok_q;
  logic [SeqBits-1:0] issued_q;

  logic [PtrBits-1:0] tail;
  logic [PtrBits-1:0] next_slot;
  logic [PtrBits-1:0] head_next;
  logic empty;
  logic head_is_tail;
  logic head_gap;
  logic head_closed;
  logic [SeqBits-1:0] head_end;
  logic [RemainBits-1:0] head_remain;
  logic [SegBeatBits-1:0] head_offset;
  logic retire;
  logic gap_issue;
  logic pop;
  logic head_drop;
  logic drop_gap;

  assign empty = (count_q == '0);
  assign tail = head_q + PtrBits'(count_q - 1'b1);
  assign next_slot = head_q + PtrBits'(count_q);
  assign head_next = head_q + 1'b1;
  assign head_is_tail = (count_q == CountBits'(1));
  assign full_o = (count_q == CountBits'(Depth));
  assign tail_open_gap_o = !empty && gap_q[tail] && !tail_closed_q;
  assign tail_open_data_o = !empty && !gap_q[tail] && !tail_closed_q;

  // head view, where the next descriptor's start is this one's end
  assign head_gap = gap_q[head_q];
  assign head_closed = !head_is_tail || tail_closed_q;
  assign head_end = head_is_tail ? accepted_i : seq_q[head_next];
  assign head_remain = head_end[RemainBits-1:0] - issued_q[RemainBits-1:0];
  assign head_offset = issued_q[SegBeatBits-1:0] - seq_q[head_q][SegBeatBits-1:0];

  // a closed data descriptor with nothing left leaves without an issue
  assign retire = !empty && !head_gap && head_closed && (head_remain == '0);

  // A descriptor of a failed memory port is hidden from the bridges and drained here once it is
  // closed, a gap at once and data one beat a cycle, so that the segment buffer throws its beats
  // away in order. The open tail waits, because its segment can still be cut short.
  assign head_drop = !empty && (drop_q[head_q] || port_gone_i[port_q[head_q]]);
  assign drop_gap = head_drop && head_gap && head_closed;
  assign drop_beat_o = head_drop && !head_gap && head_closed && (head_remain != '0);

  assign desc_valid_o = !empty && !retire && !head_drop;
  assign desc_o.gap = head_gap;
  assign desc_o.closed = head_closed;
  assign desc_o.port = port_q[head_q];
  assign desc_o.seq = issued_q;
  assign desc_o.end_seq = head_end;
  assign desc_o.addr = head_gap ? {addr_q[head_q], 6'b0} :
      {addr_q[head_q][BeatAddrBits-1:SegBeatBits], head_offset, 6'b0};

  // a segment cut short joins the gap its admission closed, while that gap is still queued
  logic merge;

  assign to_gap_merge_o = merge_ok_q && (count_q >= CountBits'(2)) &&
      !(gap_issue && (count_q == CountBits'(2)));
  assign merge = to_gap_i && to_gap_merge_o;

  // issue
  logic [IssueBits-1:0] take_beats;

  assign gap_issue = (issue_i && head_gap) || drop_gap;
  assign data_issue_o = (issue_i && !head_gap) || drop_beat_o;
  assign take_beats = drop_beat_o ? IssueBits'(1) : issue_beats_i;
  assign pop = retire || gap_issue ||
      (data_issue_o && head_closed && (head_remain == RemainBits'(take_beats)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else if (gap_issue) begin
      issued_q <= head_end;
    end else if (data_issue_o) begin
      issued_q <= issued_q + SeqBits'(take_beats);
    end
  end

  assign issued_seq_o = issued_q;

  // a barrier inside the open segment ends its gap run at a later cut, so the barrier can complete
  logic tail_close;

  assign tail_close = close_tail_i || (close_gap_i && tail_open_gap_o) ||
      (to_gap_i && tail_barrier_q);

  // queue pointers and flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      count_q <= '0;
      valid_q <= '0;
      gap_q <= '0;
      drop_q <= '0;
      tail_closed_q <= 1'b0;
      tail_barrier_q <= 1'b0;
      merge_ok_q <= 1'b0;
    end else begin
      count_q <= count_q + CountBits'(push_i) - CountBits'(pop) - CountBits'(merge);
      if (pop) begin
        head_q <= head_next;
        valid_q[head_q] <= 1'b0;
      end
      for (int unsigned index = 0; index < Depth; index++) begin
        if (valid_q[index] && port_gone_i[port_q[index]]) begin
          drop_q[index] <= 1'b1;
        end
      end
      if (push_i) begin
        valid_q[next_slot] <= 1'b1;
        gap_q[next_slot] <= push_gap_i;
        drop_q[next_slot] <= port_gone_i[push_port_i];
        tail_closed_q <= 1'b0;
      end else if (tail_close) begin
        tail_closed_q <= 1'b1;
      end
      if (push_i) begin
        tail_barrier_q <= 1'b0;
      end else if (close_gap_i && tail_open_data_o) begin
        tail_barrier_q <= 1'b1;
      end
      if (merge) begin
        valid_q[tail] <= 1'b0;
      end else if (to_gap_i) begin
        gap_q[tail] <= 1'b1;
      end

      // mergeable only right after an admission closed an open gap
      if (push_i) begin
        merge_ok_q <= !push_gap_i && tail_open_gap_o;
      end else if (to_gap_i || close_tail_i || close_gap_i || (pop && count_q == CountBits'(2))) begin
        merge_ok_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      port_q[next_slot] <= push_port_i;
      seq_q[next_slot]  <= push_seq_i;
      addr_q[next_slot] <= push_addr_i;
    end
  end

  // ports with queued descriptors
  always_comb begin
    port_busy_o = '0;
    for (int unsigned index = 0; index < Depth; index++) begin
      if (valid_q[index]) begin
        port_busy_o[port_q[index]] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);
  push_starts_at_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> push_seq_i == accepted_i);
  one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {push_i, to_gap_i, close_tail_i}
  ) && !(push_i && close_gap_i));
  merge_behind_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge |-> gap_q[tail-1'b1] && valid_q[tail-1'b1] && !(pop && count_q == CountBits'(2)));
  to_gap_needs_open_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) to_gap_i |-> tail_open_data_o);
  no_merge_past_barrier :
  assert property (@(posedge clk_i) disable iff (!rst_ni) to_gap_i && tail_barrier_q |-> !merge);

  // the beats of a segment given up part way were never issued
  dropped_segment_not_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      to_gap_i |-> issued_q <= seq_q[tail] && !(data_issue_o && head_is_tail));

  issue_only_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> desc_valid_o);
  gap_issue_only_when_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gap_issue |-> head_closed);
  data_issue_within_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_issue_o |-> take_beats != '0 &&
      32'(take_beats) <= MaxBurstBeats && RemainBits'(take_beats) <= head_remain);
  drop_not_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_drop |-> !issue_i);
  dropped_stays_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_drop && !pop |=> head_drop);
  head_starts_at_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !empty && head_gap |-> seq_q[head_q] == issued_q);
  data_head_within_segment :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !empty && !head_gap |-> head_remain <= RemainBits'(SegmentBeats) &&
      issued_q >= seq_q[head_q]);
  count_matches_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) == 32'($countones(valid_q)));
  issue_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(issue_i));
`endif

endmodule
