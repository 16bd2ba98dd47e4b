module crn_tb_pe_sink #(
    parameter int unsigned Port = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic port_rst_ni,
    input logic valid_i,
    input logic [511:0] data_i,
    input crn_pkg::crn_pe_side_t side_i,
    output crn_pkg::crn_pe_credit_t credit_o
);
  import crn_tb_pkg::*;

  // takes every flit and frees its entry at once; the full protocol check is not made here
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || !port_rst_ni) begin
      credit_o <= '0;
      pe_h[Port].bulk_left = pe_h[Port].bulk_credits;
      pe_h[Port].ctl_left  = pe_h[Port].ctl_credits;
    end else begin
      if (valid_i) begin
        pe_h[Port].flits++;
        pe_h[Port].take(data_i, side_i);
      end
      credit_o.bulk <= !pe_h[Port].withhold && pe_h[Port].bulk_left > 0;
      credit_o.ctl  <= !pe_h[Port].withhold && pe_h[Port].ctl_left > 0;
      if (!pe_h[Port].withhold && pe_h[Port].bulk_left > 0) pe_h[Port].bulk_left--;
      if (!pe_h[Port].withhold && pe_h[Port].ctl_left > 0) pe_h[Port].ctl_left--;
    end
  end

endmodule
