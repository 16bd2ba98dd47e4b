module crn_acq_in_lost #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    localparam int unsigned Rings = Cfg.mem_ports,
    localparam int unsigned SegBeatBits = $clog2(crn_pkg::SegmentBeats),
    localparam int unsigned SegAddrBits = crn_pkg::LocalAddrBits - SegBeatBits - 6
) (
    input logic clk_i,
    input logic rst_ni,

    input logic arm_i,
    input logic running_i,
    input logic single_i,
    input logic [crn_pkg::MemPortBits-1:0] single_ring_i,
    input logic [crn_pkg::SeqBits-1:0] issued_seq_i,

    input logic                    [Rings-1:0]                       ring_lost_i,
    input crn_pkg::crn_ack_state_t [Rings-1:0]                       ring_ack_i,
    input logic                    [Rings-1:0][crn_pkg::SeqBits-1:0] ring_issued_i,
    input logic                    [Rings-1:0][crn_pkg::SeqBits-1:0] origin_i,
    input logic                    [Rings-1:0][     SegAddrBits-1:0] ring_base_i,
    input logic                    [Rings-1:0][     SegAddrBits-1:0] ring_last_i,

    output logic                              pending_o,
    output logic                              write_o,
    output logic [  crn_pkg::MemPortBits-1:0] write_ring_o,
    output logic [crn_pkg::LocalAddrBits-1:0] write_addr_o
);

  import crn_pkg::*;

  // A lost ring keeps only its acknowledged writes, so the record reports the ring address of the
  // last acknowledged beat. Its segment within the ring is found by a shift-subtract remainder
  // over the ring's segment count, one bit a cycle and one request at a time, and the record is
  // final only after every request has had its turn.
  localparam int unsigned SegCountBits = SeqBits - SegBeatBits;
  localparam int unsigned StepBits = $clog2(SegCountBits + 1);
  localparam int unsigned HalfBits = SeqBits / 2;

  // Every ring of a stream with ring sets has a request of its own. A single-ring stream keeps the
  // rule of release 1.0: every loss since the arm, of the live ring or of a retiring one, gives a
  // position, and the address of the lowest of them goes to the ring in force, so a later loss
  // can lower it and never raises it. Slot Rings is that request.
  localparam int unsigned Slots = Rings + 1;
  localparam int unsigned SlotBits = $clog2(Slots);

  logic [Rings-1:0] take;
  logic [Rings-1:0] fold_q;
  logic [Rings-1:0][SeqBits-1:0] pos_q;
  logic [SeqBits-1:0] single_pos_q;
  logic [Rings-1:0] fold_pick;
  logic single_fold;

  // every slot: position, then distance of the beat before it from the origin, in two halves
  logic [Slots-1:0] low_q;
  logic [Slots-1:0] high_q;
  logic [Slots-1:0] want_q;
  logic [Slots-1:0] carry_q;
  logic [Slots-1:0] none_q;
  logic [Slots-1:0][SeqBits-1:0] dist_q;
  logic [Slots-1:0][SeqBits-1:0] slot_origin;
  logic [Slots-1:0][MemPortBits-1:0] slot_ring;

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      take[ring] = ring_lost_i[ring] && running_i && !arm_i;
      slot_origin[ring] = origin_i[ring];
      slot_ring[ring] = MemPortBits'(ring);
    end
    slot_origin[Rings] = origin_i[single_ring_i];
    slot_ring[Rings]   = single_ring_i;
  end

  // positions of a single-ring stream are folded into the lowest one, one a cycle
  always_comb begin
    fold_pick = '0;
    for (int unsigned ring = Rings; ring > 0; ring--) begin
      if (fold_q[ring-1]) begin
        fold_pick = '0;
        fold_pick[ring-1] = 1'b1;
      end
    end
  end

  assign single_fold = (fold_pick != '0);

  // the calculator takes the lowest slot whose distance is known
  logic [Slots-1:0] pick;
  logic [SlotBits-1:0] pick_slot;
  logic [MemPortBits-1:0] ring_q;
  logic busy_q;
  logic [StepBits-1:0] step_q;
  logic [SegCountBits-1:0] div_q;
  logic [SegAddrBits:0] rem_q;
  logic [SegAddrBits:0] rem_shift;
  logic [SegAddrBits:0] count_q;
  logic [SegBeatBits-1:0] beat_q;
  logic start;
  logic zero;
  logic done;

  always_comb begin
    pick = '0;
    pick_slot = '0;
    for (int unsigned slot = Slots; slot > 0; slot--) begin
      if (want_q[slot-1] && !low_q[slot-1] && !high_q[slot-1]) begin
        pick = '0;
        pick[slot-1] = 1'b1;
        pick_slot = SlotBits'(slot - 1);
      end
    end
  end

  assign start = !busy_q && (pick != '0);
  assign zero = start && none_q[pick_slot];
  assign pending_o = (want_q != '0) || (fold_q != '0) || (low_q != '0) || (high_q != '0) || busy_q;
  assign rem_shift = {rem_q[SegAddrBits-1:0], div_q[SegCountBits-1]};
  assign done = busy_q && (step_q == StepBits'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_q <= '0;
      pos_q <= '0;
      single_pos_q <= '1;
      low_q <= '0;
      high_q <= '0;
      want_q <= '0;
      carry_q <= '0;
      none_q <= '0;
      dist_q <= '0;
    end else if (arm_i) begin
      fold_q <= '0;
      single_pos_q <= '1;
      low_q <= '0;
      high_q <= '0;
      want_q <= '0;
    end else begin
      // position of the first unacknowledged beat
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (take[ring]) begin
          pos_q[ring] <= ring_ack_i[ring].pending ? ring_ack_i[ring].oldest :
              (single_i ? issued_seq_i : ring_issued_i[ring]);
          fold_q[ring] <= single_i;
        end else if (fold_pick[ring]) begin
          fold_q[ring] <= 1'b0;
        end
      end
      if (single_fold) begin
        for (int unsigned ring = 0; ring < Rings; ring++) begin
          if (fold_pick[ring] && (pos_q[ring] < single_pos_q)) begin
            single_pos_q <= pos_q[ring];
          end
        end
      end

      // a new position restarts its slot
      low_q  <= {single_fold, take & ~{Rings{single_i}}};
      high_q <= low_q;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        logic [SeqBits-1:0] pos;
        pos = (slot == Rings) ? single_pos_q : pos_q[slot];
        if (low_q[slot]) begin
          {carry_q[slot], dist_q[slot][HalfBits-1:0]} <= (HalfBits + 1)'(pos[HalfBits-1:0]) +
              (HalfBits + 1)'(~slot_origin[slot][HalfBits-1:0]);
          want_q[slot] <= 1'b1;
        end else if (high_q[slot]) begin
          // no carry out of the whole sum means the position is at or before the origin
          {none_q[slot], dist_q[slot][SeqBits-1:HalfBits]} <=
              {1'b1, pos[SeqBits-1:HalfBits]} +
              (HalfBits + 1)'(~slot_origin[slot][SeqBits-1:HalfBits]) +
              (HalfBits + 1)'(carry_q[slot]);
        end else if (start && pick[slot]) begin
          want_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_q  <= '0;
      busy_q  <= 1'b0;
      step_q  <= '0;
      div_q   <= '0;
      rem_q   <= '0;
      beat_q  <= '0;
      count_q <= '0;
    end else if (arm_i) begin
      busy_q <= 1'b0;
    end else if (start) begin
      ring_q  <= slot_ring[pick_slot];
      div_q   <= dist_q[pick_slot][SeqBits-1:SegBeatBits];
      beat_q  <= dist_q[pick_slot][SegBeatBits-1:0];
      count_q <= {1'b0, ring_last_i[slot_ring[pick_slot]]} + 1'b1;
      busy_q  <= !zero;
      step_q  <= StepBits'(SegCountBits);
      rem_q   <= '0;
    end else if (busy_q) begin
      step_q <= step_q - 1'b1;
      div_q  <= div_q << 1;
      rem_q  <= (rem_shift >= count_q) ? rem_shift - count_q : rem_shift;
      if (done) begin
        busy_q <= 1'b0;
      end
    end
  end

  // the last step's remainder, written with the ring base
  logic [  SegAddrBits:0] rem_last;
  logic [SegAddrBits-1:0] seg_addr;

  assign rem_last = (rem_shift >= count_q) ? rem_shift - count_q : rem_shift;
  assign seg_addr = ring_base_i[ring_q] + rem_last[SegAddrBits-1:0];

  assign write_o = zero || done;
  assign write_ring_o = zero ? slot_ring[pick_slot] : ring_q;
  assign write_addr_o = zero ? '0 : {seg_addr, beat_q, 6'b0};

  // the remainder is below the segment count, so its top bit is clear
  logic unused;
  always_comb begin
    unused = rem_last[SegAddrBits];
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      unused ^= ^{ring_ack_i[ring].timeout, ring_ack_i[ring].error};
    end
  end

`ifndef SYNTHESIS
  remainder_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> rem_q < count_q);
  one_request_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick) && $onehot0(fold_pick));
  loss_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(ring_lost_i));
`endif

endmodule
