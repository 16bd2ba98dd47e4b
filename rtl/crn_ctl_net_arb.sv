module crn_ctl_net_arb #(
    parameter int unsigned Count = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Count-1:0] req_i,
    input  logic             take_i,
    output logic [Count-1:0] gnt_o
);

  logic [Count-1:0] above_q;
  logic [Count-1:0] masked;
  logic [Count-1:0] pick;

  // first requester above the last winner, else the lowest
  assign masked = req_i & above_q;
  assign pick   = (masked != '0) ? masked : req_i;
  assign gnt_o  = pick & (~pick + 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1;
    end else if (take_i && (gnt_o != '0)) begin
      above_q <= ~(gnt_o | (gnt_o - 1'b1));
    end
  end

`ifndef SYNTHESIS
  grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));
  grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);
  grant_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> (gnt_o != '0));
`endif

endmodule
