module crn_ctl_net_arb_prop #(
    parameter int unsigned Count = 4
) (
    input logic             clk_i,
    input logic [Count-1:0] req_i,
    input logic             take_i
);

  localparam int unsigned IndexBits = $clog2(Count);
  localparam int unsigned WaitBits = $clog2(Count + 1);

  // reset in the first cycle only
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  logic [Count-1:0] gnt;

  crn_ctl_net_arb #(
      .Count(Count)
  ) dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (req_i),
      .take_i(take_i),
      .gnt_o (gnt)
  );

  // The watched requester is the free initial value of a register that never changes.
  logic [IndexBits-1:0] watched;
  logic watched_req;
  logic watched_served;
  logic other_served;
  logic [WaitBits-1:0] waits_q;

  always_ff @(posedge clk_i) begin
    watched <= watched;
  end

  assign watched_req = req_i[watched];
  assign watched_served = take_i && gnt[watched];
  assign other_served = take_i && (gnt != '0) && !gnt[watched];

  // grants to the others while the watched request waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waits_q <= '0;
    end else if (watched_served || !watched_req) begin
      waits_q <= '0;
    end else if (other_served && (waits_q != WaitBits'(Count))) begin
      waits_q <= waits_q + 1'b1;
    end
  end

`ifdef FORMAL
  // a raised request stays up until it is served
  logic held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= watched_req && !watched_served;
    end
  end

  always_comb begin
    assume (32'(watched) < Count);
    if (rst_ni) begin
      assume (!held_q || watched_req);
    end
  end

  // the watched requester is served within Count grants
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (waits_q < WaitBits'(Count));
      assert (!(other_served && watched_req) || (waits_q < WaitBits'(Count - 1)));
    end
  end
`else
  served_within_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waits_q < WaitBits'(Count));
`endif

endmodule
