module crn_tb_acq #(
    parameter int unsigned Port = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic port_rst_ni,
    output logic link_valid_o,
    output logic [511:0] link_data_o,
    output crn_pkg::crn_acq_side_t link_side_o,
    input crn_pkg::crn_acq_credit_t link_credit_i,
    input logic ctl_valid_i,
    input crn_pkg::crn_acq_ctl_t ctl_i,
    output logic ctl_credit_o
);
  import crn_pkg::*;
  import crn_tb_pkg::*;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_h[Port].reset();
      link_valid_o <= 1'b0;
      link_data_o  <= '0;
      link_side_o  <= '0;
      ctl_credit_o <= 1'b0;
    end else if (!port_rst_ni) begin
      acq_h[Port].device_reset(1);
      link_valid_o <= 1'b0;
      link_data_o  <= '0;
      link_side_o  <= '0;
      ctl_credit_o <= 1'b0;
    end else begin
      logic valid;
      logic [511:0] data;
      crn_acq_side_t side;
      logic ctl_credit;
      acq_h[Port].device_reset(0);
      acq_h[Port].step(link_credit_i, ctl_valid_i, ctl_i, valid, data, side, ctl_credit);
      link_valid_o <= valid;
      link_data_o  <= data;
      link_side_o  <= side;
      ctl_credit_o <= ctl_credit;
    end
  end

endmodule
