module crn_tb_mem #(
    parameter int unsigned Port = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic port_rst_ni,
    input crn_pkg::crn_mem_req_t req_i,
    output crn_pkg::crn_mem_rsp_t rsp_o
);
  import crn_pkg::*;
  import crn_tb_pkg::*;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_h[Port].reset();
      rsp_o <= '0;
    end else if (!port_rst_ni) begin
      mem_h[Port].device_reset(1);
      rsp_o <= '0;
    end else begin
      crn_mem_rsp_t rsp;
      mem_h[Port].device_reset(0);
      mem_h[Port].step(req_i, rsp);
      rsp_o <= rsp;
    end
  end

endmodule
