module crn_ctl_net_bucket #(
    parameter int unsigned IntervalBits = 8,
    parameter int unsigned DepthBits = 4
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [IntervalBits-1:0] interval_i,
    input  logic [   DepthBits-1:0] depth_i,
    input  logic                    spend_i,
    output logic                    ok_o
);

  // refill timer
  logic [IntervalBits-1:0] count_q;
  logic [IntervalBits-1:0] interval;
  logic tick;

  assign interval = (interval_i == '0) ? IntervalBits'(1) : interval_i;
  assign tick = ({1'b0, count_q} + 1'b1) >= {1'b0, interval};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= tick ? '0 : count_q + 1'b1;
    end
  end

  // tokens spent and not yet refilled, so zero is a full bucket
  logic [DepthBits-1:0] debt_q;
  logic [DepthBits-1:0] depth;
  logic refill;

  assign depth  = (depth_i == '0) ? DepthBits'(1) : depth_i;
  assign ok_o   = debt_q < depth;
  assign refill = tick && ((debt_q != '0) || spend_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      debt_q <= '0;
    end else if (spend_i != refill) begin
      debt_q <= spend_i ? debt_q + 1'b1 : debt_q - 1'b1;
    end
  end

`ifndef SYNTHESIS
  spend_needs_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spend_i |-> ok_o);
`endif

endmodule
