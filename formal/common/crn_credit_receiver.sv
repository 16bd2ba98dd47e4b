module crn_credit_receiver #(
    parameter int unsigned Lanes = 1,
    parameter int unsigned CountBits = 8,
    parameter int unsigned MaxCredits = 16,
    parameter bit Strengthen = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Lanes-1:0]                arrive_i,
    input logic [Lanes-1:0]                pulse_i,
    input logic [Lanes-1:0]                free_i,
    input logic [Lanes-1:0][CountBits-1:0] held_i
);

  // The receive entries of each lane are the free initial value of a register that never
  // changes. The receiver advertises each entry once after reset and again each time it frees
  // it, and frees entries at will.
  logic [CountBits-1:0] advertised[Lanes];
  logic [CountBits-1:0] entries_q[Lanes];
  logic [CountBits-1:0] owed_q[Lanes];
  logic [CountBits-1:0] total[Lanes];

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      advertised[lane] <= advertised[lane];
    end
  end

  // the reset advertisement is the initial owed count
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (!rst_ni) begin
        entries_q[lane] <= '0;
        owed_q[lane] <= advertised[lane];
      end else begin
        entries_q[lane] <= entries_q[lane] + CountBits'(arrive_i[lane]) - CountBits'(free_i[lane]);
        owed_q[lane] <= owed_q[lane] - CountBits'(pulse_i[lane]) + CountBits'(free_i[lane]);
      end
    end
  end

  // switch credits, the arrival on the link, receiver entries and credits not yet returned
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      total[lane] = held_i[lane] + CountBits'(arrive_i[lane]) + entries_q[lane] + owed_q[lane];
    end
  end

  // every count within the advertisement makes the sum inductive
  logic [Lanes-1:0] bounded;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      bounded[lane] = (held_i[lane] <= advertised[lane]) && (entries_q[lane] <= advertised[lane]) &&
          (owed_q[lane] <= advertised[lane]);
    end
  end

`ifdef FORMAL
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      assume (advertised[lane] <= CountBits'(MaxCredits));
      if (rst_ni) begin
        assume (!pulse_i[lane] || (owed_q[lane] != '0));
        assume (!free_i[lane] || (entries_q[lane] != '0));
      end
    end
  end

  // every arrival finds an entry whose credit the receiver returned, and no credit is lost or
  // counted twice
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        assert (!arrive_i[lane] || (entries_q[lane] + owed_q[lane] < advertised[lane]));
        assert (total[lane] == advertised[lane]);
      end
    end
  end

  // the invariant, which a bounded run leaves out to check the property alone
  always_ff @(posedge clk_i) begin
    if (rst_ni && Strengthen) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        assert (bounded[lane]);
      end
    end
  end
`else
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_sva
    arrival_has_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        arrive_i[lane] |-> entries_q[lane] + owed_q[lane] < advertised[lane]);
    credits_conserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni) total[lane] == advertised[lane]);
    counts_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bounded[lane]);
  end
`endif

endmodule
