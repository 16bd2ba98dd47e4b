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
  // over the ring's segment count, one bit a cycle and one ring at a time, and the record is final
  // only after every lost ring has had its turn.
  localparam int unsigned SegCountBits = SeqBits - SegBeatBits;
  localparam int unsigned StepBits = $clog2(SegCountBits + 1);
  localparam int unsigned HalfBits = SeqBits / 2;

  logic [Rings-1:0] fail_take;
  logic [Rings-1:0] fail_want_q;
  logic [Rings-1:0] fail_none_q;
  logic [Rings-1:0][SeqBits-1:0] fail_last_q;
  logic [Rings-1:0] fail_pick;
  logic [MemPortBits-1:0] fail_ring_q;
  logic fail_busy_q;
  logic [StepBits-1:0] fail_step_q;
  logic [SegCountBits-1:0] fail_div_q;
  logic [SegAddrBits:0] fail_rem_q;
  logic [SegAddrBits:0] fail_rem_shift;
  logic [SegAddrBits:0] fail_count_q;
  logic [SegBeatBits-1:0] fail_beat_q;
  logic fail_done;
  logic fail_start;
  logic fail_zero;
  logic [Rings-1:0] fail_take_q;
  logic [Rings-1:0] fail_high_q;
  logic [Rings-1:0] fail_carry_q;

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      fail_take[ring] = ring_lost_i[ring] && running_i && !arm_i;
    end
  end

  // lowest lost ring first, once its distance from the origin is known
  always_comb begin
    fail_pick = '0;
    for (int unsigned ring = Rings; ring > 0; ring--) begin
      if (fail_want_q[ring-1] && !fail_take_q[ring-1] && !fail_high_q[ring-1]) begin
        fail_pick = '0;
        fail_pick[ring-1] = 1'b1;
      end
    end
  end

  assign fail_start = !fail_busy_q && (fail_pick != '0);
  assign fail_zero = fail_start && ((fail_pick & fail_none_q) != '0);
  assign pending_o = (fail_want_q != '0) || fail_busy_q;
  assign fail_rem_shift = {fail_rem_q[SegAddrBits-1:0], fail_div_q[SegCountBits-1]};
  assign fail_done = fail_busy_q && (fail_step_q == StepBits'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_want_q  <= '0;
      fail_take_q  <= '0;
      fail_high_q  <= '0;
      fail_carry_q <= '0;
      fail_none_q  <= '0;
      fail_last_q  <= '0;
      fail_ring_q  <= '0;
      fail_busy_q  <= 1'b0;
      fail_step_q  <= '0;
      fail_div_q   <= '0;
      fail_rem_q   <= '0;
      fail_beat_q  <= '0;
      fail_count_q <= '0;
    end else if (arm_i) begin
      fail_want_q <= '0;
      fail_take_q <= '0;
      fail_high_q <= '0;
      fail_busy_q <= 1'b0;
    end else begin
      fail_take_q <= fail_take;
      fail_high_q <= fail_take_q;
      // position of the first unacknowledged beat, then distance of the beat before it
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (fail_take[ring]) begin
          fail_want_q[ring] <= 1'b1;
          fail_last_q[ring] <= ring_ack_i[ring].pending ? ring_ack_i[ring].oldest :
              ring_issued_i[ring];
        end else if (fail_take_q[ring]) begin
          {fail_carry_q[ring], fail_last_q[ring][HalfBits-1:0]} <=
              (HalfBits + 1)'(fail_last_q[ring][HalfBits-1:0]) +
              (HalfBits + 1)'(~origin_i[ring][HalfBits-1:0]);
        end else if (fail_high_q[ring]) begin
          // no carry out of the whole sum means the position is at or before the origin
          {fail_none_q[ring], fail_last_q[ring][SeqBits-1:HalfBits]} <=
              {1'b1, fail_last_q[ring][SeqBits-1:HalfBits]} +
              (HalfBits + 1)'(~origin_i[ring][SeqBits-1:HalfBits]) +
              (HalfBits + 1)'(fail_carry_q[ring]);
        end else if (fail_start && fail_pick[ring]) begin
          fail_want_q[ring] <= 1'b0;
        end
      end
      if (fail_start) begin
        for (int unsigned ring = 0; ring < Rings; ring++) begin
          if (fail_pick[ring]) begin
            fail_ring_q  <= MemPortBits'(ring);
            fail_div_q   <= fail_last_q[ring][SeqBits-1:SegBeatBits];
            fail_beat_q  <= fail_last_q[ring][SegBeatBits-1:0];
            fail_count_q <= {1'b0, ring_last_i[ring]} + 1'b1;
          end
        end
        fail_busy_q <= !fail_zero;
        fail_step_q <= StepBits'(SegCountBits);
        fail_rem_q  <= '0;
      end else if (fail_busy_q) begin
        fail_step_q <= fail_step_q - 1'b1;
        fail_div_q <= fail_div_q << 1;
        fail_rem_q <= (fail_rem_shift >= fail_count_q) ? fail_rem_shift - fail_count_q :
            fail_rem_shift;
        if (fail_done) begin
          fail_busy_q <= 1'b0;
        end
      end
    end
  end

  logic [MemPortBits-1:0] fail_zero_ring;

  always_comb begin
    fail_zero_ring = '0;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (fail_pick[ring]) begin
        fail_zero_ring = MemPortBits'(ring);
      end
    end
  end

  // the last step's remainder, written with the ring base
  logic [  SegAddrBits:0] fail_rem_last;
  logic [SegAddrBits-1:0] fail_seg_addr;

  assign fail_rem_last = (fail_rem_shift >= fail_count_q) ? fail_rem_shift - fail_count_q :
      fail_rem_shift;
  assign fail_seg_addr = ring_base_i[fail_ring_q] + fail_rem_last[SegAddrBits-1:0];

  // the remainder is below the segment count, so its top bit is clear
  logic unused_fail;
  always_comb begin
    unused_fail = fail_rem_last[SegAddrBits];
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      unused_fail ^= ^{ring_ack_i[ring].timeout, ring_ack_i[ring].error};
    end
  end

  assign write_o = fail_zero || fail_done;
  assign write_ring_o = fail_zero ? fail_zero_ring : fail_ring_q;
  assign write_addr_o = fail_zero ? '0 : {fail_seg_addr, fail_beat_q, 6'b0};

`ifndef SYNTHESIS
  remainder_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fail_busy_q |-> fail_rem_q < fail_count_q);
  one_ring_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(fail_pick));
  loss_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(ring_lost_i));
`endif

endmodule
