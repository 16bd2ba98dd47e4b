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

  // Tokens held. The count resets to all ones and is read through a clamp to the depth in force,
  // so a bucket is full after reset at any depth and a lower depth drops the excess at once.
  logic [DepthBits-1:0] tokens_q;
  logic [DepthBits-1:0] depth;
  logic [DepthBits-1:0] held;
  logic refill;

  assign depth  = (depth_i == '0) ? DepthBits'(1) : depth_i;
  assign held   = (tokens_q > depth) ? depth : tokens_q;
  assign ok_o   = held != '0;
  assign refill = tick && ((held < depth) || spend_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_q <= '1;
    end else if (spend_i == refill) begin
      tokens_q <= held;
    end else begin
      tokens_q <= spend_i ? held - 1'b1 : held + 1'b1;
    end
  end

`ifndef SYNTHESIS
  spend_needs_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spend_i |-> ok_o);
  token_only_on_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && !tick |=> tokens_q <= $past(held));
  never_above_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(rst_ni) |-> tokens_q <= $past(depth));
`endif

endmodule
