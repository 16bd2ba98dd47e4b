module crn_stats_counter_prop #(
    parameter int unsigned Width = 5,
    parameter int unsigned IncBits = 2,
    parameter bit Saturate = 1'b0
) (
    input logic               clk_i,
    input logic [IncBits-1:0] inc_i,
    input logic               capture_i,
    input logic               clear_i
);

  localparam int unsigned SinceBits = Width + 2;
  localparam logic [Width-1:0] Top = '1;

  // reset in the first cycle only
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  logic [Width-1:0] value;

  crn_stats_counter #(
      .Width   (Width),
      .IncBits (IncBits),
      .Saturate(Saturate)
  ) dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .inc_i    (inc_i),
      .capture_i(capture_i),
      .clear_i  (clear_i),
      .value_o  (value)
  );

  // Events of the period so far, by the cycle of their input: a capture in cycle c takes every
  // event before c, and a clear in c starts the next period with the event of c. For a saturating
  // counter the count is kept wider than the counter and stops at its own top.
  logic [SinceBits-1:0] since_q;
  logic [SinceBits:0] since_sum;
  logic [SinceBits-1:0] since_next;
  logic [Width-1:0] expect_value;
  logic [Width-1:0] expect_q;
  logic check_q;

  assign since_sum = {1'b0, since_q} + (SinceBits + 1)'(inc_i);
  assign since_next = (Saturate && since_sum[SinceBits]) ? '1 : since_sum[SinceBits-1:0];

  always_comb begin
    if (!Saturate) begin
      expect_value = since_q[Width-1:0];
    end else if (since_q > SinceBits'(Top)) begin
      expect_value = Top;
    end else begin
      expect_value = since_q[Width-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '0;
      expect_q <= '0;
      check_q <= 1'b0;
    end else begin
      since_q <= (capture_i && clear_i) ? SinceBits'(inc_i) : since_next;
      check_q <= capture_i;
      if (capture_i) begin
        expect_q <= expect_value;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (!clear_i || capture_i);
    end else begin
      assume (inc_i == '0);
      assume (!capture_i);
    end
  end

  // the copy holds exactly the events of the period before its capture
  always_ff @(posedge clk_i) begin
    if (rst_ni && check_q) begin
      assert (value == expect_q);
    end
  end
`else
  capture_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_q |-> value == expect_q);
`endif

endmodule
