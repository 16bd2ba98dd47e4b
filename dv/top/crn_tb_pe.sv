module crn_tb_pe #(
    parameter int unsigned Port = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic [511:0] data_i,
    input crn_pkg::crn_pe_side_t side_i,
    output crn_pkg::crn_pe_credit_t credit_o
);
  import crn_pkg::*;
  import crn_tb_pkg::*;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pe_h[Port].reset();
      credit_o <= '0;
    end else begin
      crn_pe_credit_t credit;
      pe_h[Port].step(valid_i, data_i, side_i, credit);
      credit_o <= credit;
    end
  end

endmodule
