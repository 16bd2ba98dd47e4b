module crn_contain_acq #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    parameter int unsigned Port = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                            valid_i,
    input crn_pkg::crn_acq_side_t                          side_i,
    input logic                     [crn_pkg::MsgBits-1:0] data_i,
    input crn_pkg::crn_acq_credit_t                        credit_i,
    input logic                                            ctl_valid_i,
    input crn_pkg::crn_acq_ctl_t                           ctl_i,

    output logic              err_valid_o,
    output crn_pkg::crn_err_t err_o,

    input logic clear_i
);

  import crn_pkg::*;

  // lane index, also the detail code of a credit overflow
  localparam int unsigned LaneBulk = 0;
  localparam int unsigned LaneResp = 5;
  localparam int unsigned Lanes = 6;
  localparam int unsigned LaneBits = 3;
  localparam int unsigned HeldBits = 8;
  localparam int unsigned PacketBits = $clog2(SegmentBeats + 1);
  localparam logic [HeldBits-1:0] HeldMax = '1;
  localparam logic [PacketBits-1:0] PacketMax = PacketBits'(SegmentBeats);

  typedef enum logic [3:0] {
    RuleNone        = 4'd0,
    RuleBulkClass   = 4'd1,
    RuleCtlClass    = 4'd2,
    RuleCtlFirst    = 4'd3,
    RuleCtlLast     = 4'd4,
    RuleCtlMark     = 4'd5,
    RuleFirstInside = 4'd6,
    RuleNoFirst     = 4'd7,
    RuleLong        = 4'd8,
    RuleOpcode      = 4'd9
  } rule_e;

  // input register
  logic in_valid_q;
  crn_acq_side_t in_side_q;
  crn_ctl_msg_t in_msg_q;
  logic [Lanes-1:0] returned_q;
  logic request_sent;
  crn_ctl_msg_t out_msg;

  assign out_msg = crn_ctl_msg_t'(ctl_i.data);
  assign request_sent = ctl_valid_i && !ctl_i.trig &&
      ((out_msg.opcode == OpRegRead) || (out_msg.opcode == OpRegWrite));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_side_q  <= '0;
      returned_q <= '0;
    end else if (clear_i) begin
      in_valid_q <= 1'b0;
      in_side_q  <= '0;
      returned_q <= '0;
    end else begin
      in_valid_q <= valid_i;
      in_side_q <= side_i;
      returned_q <= {
        request_sent,
        credit_i.event_pe1,
        credit_i.event_pe0,
        credit_i.event_host,
        credit_i.barrier,
        credit_i.bulk
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      in_msg_q <= crn_ctl_msg_t'(data_i);
    end
  end

  // lane of the flit
  logic class_known;
  logic [LaneBits-1:0] lane;

  assign class_known = !in_side_q.ctl || (in_side_q.cls <= ClsEventPe1);

  always_comb begin
    if (!in_side_q.ctl) begin
      lane = LaneBits'(LaneBulk);
    end else if (in_side_q.cls == ClsResp) begin
      lane = LaneBits'(LaneResp);
    end else begin
      lane = LaneBits'(in_side_q.cls);
    end
  end

  // credits the module holds, as returned by the switch
  logic [HeldBits-1:0] held_q[Lanes];
  logic [Lanes-1:0] lane_hit;
  logic [Lanes-1:0] lane_ready;
  logic [Lanes-1:0] lane_used;
  logic overflow;

  // a credit returned in the cycle of the flit may already be spent on it
  always_comb begin
    for (int unsigned index = 0; index < Lanes; index++) begin
      lane_hit[index]   = in_valid_q && class_known && (lane == LaneBits'(index));
      lane_ready[index] = (held_q[index] != '0) || returned_q[index];
    end
  end

  assign lane_used = lane_hit & lane_ready;
  assign overflow  = (lane_hit & ~lane_ready) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < Lanes; index++) begin
        held_q[index] <= '0;
      end
    end else if (clear_i) begin
      for (int unsigned index = 0; index < Lanes; index++) begin
        held_q[index] <= '0;
      end
    end else begin
      for (int unsigned index = 0; index < Lanes; index++) begin
        if (returned_q[index] && !lane_used[index] && (held_q[index] != HeldMax)) begin
          held_q[index] <= held_q[index] + 1'b1;
        end else if (!returned_q[index] && lane_used[index]) begin
          held_q[index] <= held_q[index] - 1'b1;
        end
      end
    end
  end

  // framing and message rules, lowest number first
  logic open_q;
  logic [PacketBits-1:0] beats_q;
  logic opcode_bad;
  rule_e rule;

  always_comb begin
    unique case (in_side_q.cls)
      ClsResp:
      opcode_bad = (in_msg_q.opcode != OpRegReadResp) && (in_msg_q.opcode != OpRegWriteResp);
      ClsBarrier: opcode_bad = (in_msg_q.opcode != OpStop) && (in_msg_q.opcode != OpFlush);
      default: opcode_bad = (in_msg_q.opcode != OpEvent);
    endcase
  end

  always_comb begin
    rule = RuleNone;
    if (!in_side_q.ctl) begin
      if (in_side_q.cls != ClsResp) begin
        rule = RuleBulkClass;
      end else if (in_side_q.first && open_q) begin
        rule = RuleFirstInside;
      end else if (!in_side_q.first && !open_q) begin
        rule = RuleNoFirst;
      end else if (!in_side_q.first && (beats_q == PacketMax)) begin
        rule = RuleLong;
      end
    end else if (!class_known) begin
      rule = RuleCtlClass;
    end else if (!in_side_q.first) begin
      rule = RuleCtlFirst;
    end else if (!in_side_q.last) begin
      rule = RuleCtlLast;
    end else if (in_side_q.mark) begin
      rule = RuleCtlMark;
    end else if (opcode_bad) begin
      rule = RuleOpcode;
    end
  end

  // only a beat that is taken moves the open packet on
  logic bulk_taken;

  assign bulk_taken = lane_used[LaneBulk] && (rule == RuleNone);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      beats_q <= '0;
    end else if (clear_i) begin
      open_q  <= 1'b0;
      beats_q <= '0;
    end else if (bulk_taken) begin
      open_q  <= !in_side_q.last;
      beats_q <= in_side_q.first ? PacketBits'(1) : beats_q + 1'b1;
    end
  end

  // report
  always_comb begin
    err_valid_o = 1'b0;
    err_o = '{cause: ErrNone, port: PortIdBits'(PortAcq0 + Port), info: '0};
    if (in_valid_q && !class_known) begin
      err_valid_o = 1'b1;
      err_o.cause = ErrMalformedFlit;
      err_o.info  = ErrInfoBits'(RuleCtlClass);
    end else if (overflow) begin
      err_valid_o = 1'b1;
      err_o.cause = ErrCreditOverflow;
      err_o.info  = ErrInfoBits'(lane);
    end else if (in_valid_q && (rule != RuleNone)) begin
      err_valid_o = 1'b1;
      err_o.cause = ErrMalformedFlit;
      err_o.info  = ErrInfoBits'(rule);
    end
  end

  logic unused_msg;
  assign unused_msg = ^{in_msg_q.src, in_msg_q.dst, in_msg_q.tag, in_msg_q.payload, out_msg.src,
                       out_msg.dst, out_msg.tag, out_msg.payload, in_side_q.trig_id};

`ifndef SYNTHESIS
  // the switch never returns more credits than a lane or class has
  bulk_credits_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q[LaneBulk] <= HeldBits'(Cfg.bulk_credits));
  barrier_credits_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q[1] <= HeldBits'(Cfg.barrier_credits));
  event_credits_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q[2] <= HeldBits'(Cfg.event_credits) && held_q[3] <= HeldBits'(Cfg.event_credits) &&
      held_q[4] <= HeldBits'(Cfg.event_credits));

  one_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid_o |-> in_valid_q);

  open_packet_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_q |-> beats_q != '0 && beats_q <= PacketMax);
`endif

endmodule
