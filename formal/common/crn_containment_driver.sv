module crn_containment_driver #(
    parameter int unsigned Ports = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Ports-1:0] fence_rise_i,
    input logic [Ports-1:0] clear_start_i,
    input logic [Ports-1:0] clear_end_i,

    output logic [Ports-1:0] fence_o,
    output logic [Ports-1:0] clear_o,
    output logic [Ports-1:0] fence_q_o,
    output logic [Ports-1:0] clear_q_o,
    output logic [Ports-1:0] fenced_q_o,
    output logic [Ports-1:0] cleared_q_o
);

  // Containment of each port in the order of the specification: the fence rises in any cycle,
  // the clear starts in any later cycle of the fence and lasts one cycle or more, and the fence
  // falls with the clear. A fence may rise again in any cycle of the bring-up.
  logic [Ports-1:0] fence;
  logic [Ports-1:0] clear;
  logic [Ports-1:0] fence_q;
  logic [Ports-1:0] clear_q;

  assign fence = fence_q | fence_rise_i;
  assign clear = clear_q | (fence_q & clear_start_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q <= '0;
      clear_q <= '0;
    end else begin
      fence_q <= fence & ~(clear & clear_end_i);
      clear_q <= clear & ~clear_end_i;
    end
  end

  // the fence and the clear of the cycle before
  logic [Ports-1:0] fenced_q;
  logic [Ports-1:0] cleared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fenced_q  <= '0;
      cleared_q <= '0;
    end else begin
      fenced_q  <= fence;
      cleared_q <= clear;
    end
  end

  assign fence_o = fence;
  assign clear_o = clear;
  assign fence_q_o = fence_q;
  assign clear_q_o = clear_q;
  assign fenced_q_o = fenced_q;
  assign cleared_q_o = cleared_q;

endmodule
