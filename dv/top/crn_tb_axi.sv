module crn_tb_axi #(
    parameter int unsigned Requester = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic port_rst_ni,
    output crn_pkg::crn_sub_req_t req_o,
    input crn_pkg::crn_sub_rsp_t rsp_i
);
  import crn_pkg::*;
  import crn_tb_pkg::*;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_h[Requester].reset();
      req_o <= '0;
    end else if (!port_rst_ni) begin
      axi_h[Requester].device_reset(1);
      req_o <= '0;
    end else begin
      crn_sub_req_t req;
      axi_h[Requester].device_reset(0);
      axi_h[Requester].step(rsp_i, req);
      req_o <= req;
    end
  end

endmodule
