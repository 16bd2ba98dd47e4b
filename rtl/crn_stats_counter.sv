module crn_stats_counter #(
    parameter int unsigned Width = 32,
    parameter int unsigned IncBits = 1,
    parameter bit Saturate = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [IncBits-1:0] inc_i,
    input logic               capture_i,
    input logic               clear_i,

    output logic [Width-1:0] value_o
);

  logic [IncBits-1:0] inc_q;
  logic [Width-1:0] count_q;
  logic [Width-1:0] shadow_q;
  logic [Width:0] sum;
  logic [Width-1:0] count_next;

  // the increment is registered, so the adder sees only flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= '0;
    end else begin
      inc_q <= inc_i;
    end
  end

  assign sum = {1'b0, count_q} + (Width + 1)'(inc_q);
  assign count_next = (Saturate && sum[Width]) ? '1 : sum[Width-1:0];

  // the capture takes this cycle's increment, a clear starts the next period after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      shadow_q <= '0;
    end else begin
      count_q <= (capture_i && clear_i) ? '0 : count_next;
      if (capture_i) begin
        shadow_q <= count_next;
      end
    end
  end

  assign value_o = shadow_q;

`ifndef SYNTHESIS
  initial begin
    assert (IncBits < Width)
    else $fatal(1, "increment wider than the counter");
  end

  clear_with_capture :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> capture_i);
  if (Saturate) begin : gen_saturate_checks
    saturated_stays :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_q == '1 && !clear_i |=> count_q == '1);
  end
`endif

endmodule
