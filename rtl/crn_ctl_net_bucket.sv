module crn_ctl_net_bucket #(
    parameter int unsigned DepthBits = 4
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 tick_i,
    input  logic [DepthBits-1:0] depth_i,
    input  logic                 spend_i,
    output logic                 ok_o
);

  // tokens spent and not yet refilled, so zero is a full bucket
  logic [DepthBits-1:0] debt_q;
  logic [DepthBits-1:0] depth;
  logic refill;

  assign depth  = (depth_i == '0) ? DepthBits'(1) : depth_i;
  assign ok_o   = debt_q < depth;
  assign refill = tick_i && ((debt_q != '0) || spend_i);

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
