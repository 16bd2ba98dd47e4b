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
  // last acknowledged beat. One request at a time, its distance from the origin is summed a part
  // a cycle, and its segment within the ring is found by a shift-subtract remainder over the
  // ring's segment count, one bit a cycle. The record is final only after every request has had
  // its turn.
  localparam int unsigned SegCountBits = SeqBits - SegBeatBits;
  localparam int unsigned StepBits = $clog2(SegCountBits + 1);
  localparam int unsigned PartBits = 16;
  localparam int unsigned Parts = SeqBits / PartBits;
  localparam int unsigned PartIndexBits = $clog2(Parts);

  // Every ring of a stream with ring sets has a request of its own. A single-ring stream keeps the
  // rule of release 1.0: every loss since the arm, of the live ring or of a retiring one, gives a
  // position, and the address of the lowest of them goes to the ring in force, so a later loss
  // can lower it and never raises it. Slot Rings is that request.
  localparam int unsigned Slots = Rings + 1;

  typedef enum logic [1:0] {
    CalcIdle,
    CalcSum,
    CalcDivide,
    CalcWrite
  } calc_state_e;

  logic [Rings-1:0] take;
  logic [Rings-1:0] fold_q;
  logic [Rings-1:0][SeqBits-1:0] pos_q;
  logic [Rings-1:0][SeqBits-1:0] loss_origin_q;
  logic [Rings-1:0][SegAddrBits-1:0] loss_base_q;
  logic [Rings-1:0][SegAddrBits-1:0] loss_last_q;
  logic [SeqBits-1:0] single_pos_q;
  logic [Rings-1:0] fold_pick;
  logic single_fold;
  logic [Slots-1:0] want_q;
  logic [Rings-1:0][SeqBits-1:0] ring_issued_q;
  logic [SeqBits-1:0] issued_seq_q;

  assign take = ring_lost_i & {Rings{running_i && !arm_i}};

  // The acknowledge state at the pulse is that of the cycle before it, so the issue positions are
  // taken from that cycle too. A burst issued since then was dropped by the fenced bridge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_issued_q <= '0;
      issued_seq_q  <= '0;
    end else begin
      ring_issued_q <= ring_issued_i;
      issued_seq_q  <= issued_seq_i;
    end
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

  // the calculator takes the lowest slot that waits, through one-hot selects
  logic [Slots-1:0] pick;
  logic [Slots-1:0] picked;
  logic start;
  logic [SeqBits-1:0] pick_pos;
  logic [SeqBits-1:0] pick_origin;
  logic [SegAddrBits-1:0] pick_base;
  logic [SegAddrBits-1:0] pick_last;
  logic [MemPortBits-1:0] pick_ring;
  calc_state_e state_q;

  always_comb begin
    pick = '0;
    for (int unsigned slot = Slots; slot > 0; slot--) begin
      if (want_q[slot-1]) begin
        pick = '0;
        pick[slot-1] = 1'b1;
      end
    end
  end

  assign start  = (state_q == CalcIdle) && (want_q != '0);
  assign picked = start ? pick : '0;

  always_comb begin
    pick_pos = {SeqBits{pick[Rings]}} & single_pos_q;
    pick_ring = {MemPortBits{pick[Rings]}} & single_ring_i;
    pick_origin = '0;
    pick_base = '0;
    pick_last = '0;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      logic in_force;
      in_force = pick[Rings] && (single_ring_i == MemPortBits'(ring));
      pick_pos |= {SeqBits{pick[ring]}} & pos_q[ring];
      pick_ring |= {MemPortBits{pick[ring]}} & MemPortBits'(ring);
      pick_origin |= ({SeqBits{pick[ring]}} & loss_origin_q[ring]) |
          ({SeqBits{in_force}} & origin_i[ring]);
      pick_base |= ({SegAddrBits{pick[ring]}} & loss_base_q[ring]) |
          ({SegAddrBits{in_force}} & ring_base_i[ring]);
      pick_last |= ({SegAddrBits{pick[ring]}} & loss_last_q[ring]) |
          ({SegAddrBits{in_force}} & ring_last_i[ring]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_q <= '0;
      pos_q <= '0;
      loss_origin_q <= '0;
      loss_base_q <= '0;
      loss_last_q <= '0;
      single_pos_q <= '1;
      want_q <= '0;
    end else if (arm_i) begin
      fold_q <= '0;
      single_pos_q <= '1;
      want_q <= '0;
    end else begin
      // Position of the first unacknowledged beat, with the ring's origin and geometry as they
      // stood at the loss. They are taken in the cycle of the pulse because a hand-over from that
      // cycle on can start the lost ring again from the accepted beats or re-base it.
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (take[ring]) begin
          pos_q[ring] <= ring_ack_i[ring].pending ? ring_ack_i[ring].oldest :
              (single_i ? issued_seq_q : ring_issued_q[ring]);
          loss_origin_q[ring] <= origin_i[ring];
          loss_base_q[ring] <= ring_base_i[ring];
          loss_last_q[ring] <= ring_last_i[ring];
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

      // a new position puts its slot in line again
      want_q <= (want_q & ~picked) | {single_fold, take & ~{Rings{single_i}}};
    end
  end

  // distance of the beat before the position from the origin, then the remainder
  logic [MemPortBits-1:0] ring_q;
  logic [PartIndexBits-1:0] part_q;
  logic [StepBits-1:0] step_q;
  logic [SeqBits-1:0] dist_q;
  logic [SeqBits-1:0] origin_q;
  logic [SegAddrBits-1:0] base_q;
  logic carry_q;
  logic [SegAddrBits:0] rem_q;
  logic [SegAddrBits:0] count_q;
  logic [PartBits:0] part_sum;
  logic [PartBits-1:0] origin_part;
  logic [SegAddrBits:0] rem_shift;
  logic [SegAddrBits:0] rem_next;
  logic zero;
  logic done;

  // The origin part is inverted at its own width before it is widened. Inverted inside the size
  // cast, it would be widened first and set the carry bit of every part.
  assign origin_part = ~origin_q[PartBits-1:0];

  // the sum is position plus the inverted origin, one less than their difference
  assign part_sum = (PartBits + 1)'(dist_q[PartBits-1:0]) + (PartBits + 1)'(origin_part) +
      (PartBits + 1)'(carry_q);

  // no carry out of the whole sum means the position is at or before the origin
  assign zero = (state_q == CalcDivide) && !carry_q;
  assign done = (state_q == CalcWrite);

  assign rem_shift = {rem_q[SegAddrBits-1:0], dist_q[SeqBits-1]};
  assign rem_next = (rem_shift >= count_q) ? rem_shift - count_q : rem_shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= CalcIdle;
      ring_q   <= '0;
      part_q   <= '0;
      step_q   <= '0;
      dist_q   <= '0;
      origin_q <= '0;
      base_q   <= '0;
      carry_q  <= 1'b0;
      rem_q    <= '0;
      count_q  <= '0;
    end else if (arm_i) begin
      state_q <= CalcIdle;
    end else if (state_q == CalcIdle) begin
      if (start) begin
        state_q  <= CalcSum;
        ring_q   <= pick_ring;
        dist_q   <= pick_pos;
        origin_q <= pick_origin;
        base_q   <= pick_base;
        count_q  <= {1'b0, pick_last} + 1'b1;
        carry_q  <= 1'b0;
        part_q   <= '0;
      end
    end else if (state_q == CalcSum) begin
      dist_q   <= {part_sum[PartBits-1:0], dist_q[SeqBits-1:PartBits]};
      origin_q <= {{PartBits{1'b0}}, origin_q[SeqBits-1:PartBits]};
      carry_q  <= part_sum[PartBits];
      part_q   <= part_q + 1'b1;
      if (part_q == PartIndexBits'(Parts - 1)) begin
        state_q <= CalcDivide;
        step_q  <= StepBits'(SegCountBits);
        rem_q   <= '0;
      end
    end else if (zero || done) begin
      state_q <= CalcIdle;
    end else begin
      step_q <= step_q - 1'b1;
      dist_q[SeqBits-1:SegBeatBits] <= dist_q[SeqBits-1:SegBeatBits] << 1;
      rem_q <= rem_next;
      if (step_q == StepBits'(1)) begin
        state_q <= CalcWrite;
      end
    end
  end

  // the remainder, written with the ring base a cycle after the last step
  logic [SegAddrBits-1:0] seg_addr;

  assign seg_addr = base_q + rem_q[SegAddrBits-1:0];

  // a pulse counts from its own cycle, so a stop completed with it waits for its address
  assign pending_o = (want_q != '0) || (fold_q != '0) || (state_q != CalcIdle) ||
      (running_i && (ring_lost_i != '0));
  assign write_o = zero || done;
  assign write_ring_o = ring_q;
  assign write_addr_o = zero ? '0 : {seg_addr, dist_q[SegBeatBits-1:0], 6'b0};

  // the remainder is below the segment count, so its top bit is clear
  logic unused;
  always_comb begin
    unused = rem_q[SegAddrBits];
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      unused ^= ^{ring_ack_i[ring].timeout, ring_ack_i[ring].error};
    end
  end

`ifndef SYNTHESIS
  calc_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q inside {CalcIdle, CalcSum,
                                                                          CalcDivide, CalcWrite});
  remainder_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {CalcDivide, CalcWrite} |-> rem_q < count_q);
  one_request_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick) && $onehot0(fold_pick));
  loss_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(ring_lost_i));
`endif

endmodule
