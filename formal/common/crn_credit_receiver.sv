module crn_credit_receiver #(
    parameter int unsigned Lanes = 1,
    parameter int unsigned CountBits = 8,
    parameter int unsigned MaxCredits = 16,
    parameter bit Strengthen = 1'b1,
    parameter bit Contained = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Lanes-1:0]                arrive_i,
    input logic [Lanes-1:0]                pulse_i,
    input logic [Lanes-1:0]                free_i,
    input logic [Lanes-1:0][CountBits-1:0] held_i,

    input logic [Lanes-1:0]                clear_i,
    input logic [Lanes-1:0][CountBits-1:0] entries_i,
    input logic [Lanes-1:0][CountBits-1:0] written_off_i,
    input logic [Lanes-1:0]                invariant_i,
    input logic [Lanes-1:0]                fence_i,
    input logic [Lanes-1:0]                cleared_i,

    output logic [Lanes-1:0]                pulse_o,
    output logic [Lanes-1:0][CountBits-1:0] advertised_o,
    output logic [Lanes-1:0][CountBits-1:0] entries_o,
    output logic [Lanes-1:0][CountBits-1:0] owed_o
);

  // The receive entries of each lane are the free initial value of a register without reset,
  // and each clear takes a new number from entries_i. The receiver is in reset while its clear
  // lasts. Otherwise it returns a credit that it owes and frees a held entry in any cycle.
  logic [CountBits-1:0] advertised[Lanes];
  logic [Lanes-1:0] pulse;
  logic [Lanes-1:0] free;
  logic [CountBits-1:0] entries_q[Lanes];
  logic [CountBits-1:0] owed_q[Lanes];
  logic [CountBits-1:0] total[Lanes];

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      pulse[lane] = pulse_i[lane] && (owed_q[lane] != '0) && !clear_i[lane];
      free[lane] = free_i[lane] && (entries_q[lane] != '0) && !clear_i[lane];
      advertised_o[lane] = advertised[lane];
      entries_o[lane] = entries_q[lane];
      owed_o[lane] = owed_q[lane];
    end
  end

  assign pulse_o = pulse;

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (rst_ni && clear_i[lane]) begin
        advertised[lane] <= entries_i[lane];
      end
    end
  end

  // the reset advertisement is the initial owed count
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (!rst_ni) begin
        entries_q[lane] <= '0;
        owed_q[lane] <= advertised[lane];
      end else if (clear_i[lane]) begin
        entries_q[lane] <= '0;
        owed_q[lane] <= entries_i[lane];
      end else begin
        entries_q[lane] <= entries_q[lane] + CountBits'(arrive_i[lane]) - CountBits'(free[lane]);
        owed_q[lane] <= owed_q[lane] - CountBits'(pulse[lane]) + CountBits'(free[lane]);
      end
    end
  end

  // switch credits, the arrival on the link, receiver entries, credits not yet returned and
  // credits that the sender wrote off
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      total[lane] = held_i[lane] + CountBits'(arrive_i[lane]) + entries_q[lane] + owed_q[lane] +
          written_off_i[lane];
    end
  end

  // every count within the advertisement, with the harness's own terms, makes the sum inductive
  logic [Lanes-1:0] bounded;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      bounded[lane] = (held_i[lane] <= advertised[lane]) && (entries_q[lane] <= advertised[lane]) &&
          (owed_q[lane] <= advertised[lane]) && invariant_i[lane];
    end
  end

`ifdef FORMAL
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      assume (advertised[lane] <= CountBits'(MaxCredits));
    end
  end

  // every arrival finds an entry whose credit the receiver returned, and no credit is lost or
  // counted twice
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        assert (!arrive_i[lane] || (entries_q[lane] + owed_q[lane] + written_off_i[lane] <
                                    advertised[lane]));
        assert (total[lane] == advertised[lane]);
      end
    end
  end

  // Once the fence is down, the switch holds every credit that the receiver does not hold, owe
  // or have on the link, and in the cycle after a clear it holds none.
  always_ff @(posedge clk_i) begin
    if (rst_ni && Contained) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        assert (fence_i[lane] || arrive_i[lane] || (entries_q[lane] != '0) ||
                (owed_q[lane] != '0) || (held_i[lane] == advertised[lane]));
        assert (!cleared_i[lane] || (held_i[lane] == '0));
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
  // the model takes its reset at the first edge, so the checks start one edge later
  logic checked_q = 1'b0;

  always_ff @(posedge clk_i) begin
    checked_q <= rst_ni;
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_sva
    arrival_has_entry :
    assert property (@(posedge clk_i) disable iff (!checked_q)
        arrive_i[lane] |-> entries_q[lane] + owed_q[lane] + written_off_i[lane] < advertised[lane]);
    credits_conserved :
    assert property (@(posedge clk_i) disable iff (!checked_q) total[lane] == advertised[lane]);
    counts_bounded :
    assert property (@(posedge clk_i) disable iff (!checked_q) bounded[lane]);

    if (Contained) begin : gen_contained
      full_count_after_bring_up :
      assert property (@(posedge clk_i) disable iff (!checked_q)
          !fence_i[lane] && !arrive_i[lane] && entries_q[lane] == '0 && owed_q[lane] == '0 |->
          held_i[lane] == advertised[lane]);
      cleared_to_zero :
      assert property (@(posedge clk_i) disable iff (!checked_q)
          cleared_i[lane] |-> held_i[lane] == '0);
    end
  end
`endif

endmodule
