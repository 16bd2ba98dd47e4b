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
    if (!rst_ni || !port_rst_ni) begin
      if (port_rst_ni == 1'b0 && rst_ni && !mem_h[Port].in_port_reset) mem_h[Port].port_resets++;
      mem_h[Port].in_port_reset = rst_ni && !port_rst_ni;
      mem_h[Port].reset();
      rsp_o <= '0;
    end else begin
      crn_mem_rsp_t rsp;
      mem_h[Port].in_port_reset = 1'b0;
      mem_h[Port].step(req_i, rsp);
      rsp_o <= rsp;
    end
  end

endmodule
