module crn_xbar_ledger
  import crn_pkg::*;
#(
    parameter crn_cfg_t Cfg = CrnCfgFull,
    localparam int unsigned Ports = Cfg.mem_ports,
    localparam int unsigned Reqs = Cfg.req_ports,
    localparam int unsigned LenBits = 5
) (
    input logic clk_i,
    input logic rst_ni,
    // only the weights and the quantum are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input crn_sw_cfg_t sw_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // charges of the memory-port schedulers, registered there
    input logic [Ports-1:0]              charge_valid_i,
    input logic [Ports-1:0]              charge_credit_i,
    input logic [Ports-1:0][ReqBits-1:0] charge_req_i,
    input logic [Ports-1:0][LenBits-1:0] charge_len_i,

    // queue state seen by each scheduler
    input logic [Ports-1:0][Reqs-1:0] backlog_i,
    input logic [Ports-1:0]           stalled_i,
    input logic [Ports-1:0]           free_i,

    // a cleared requester starts again from zero
    input logic [Reqs-1:0] clear_i,

    output logic [Ports-1:0][Reqs-1:0] credit_o,
    output logic [ Reqs-1:0]           positive_o,
    output logic                       round_o,
    output logic [ Reqs-1:0]           age_o,
    output logic [ Reqs-1:0][Reqs-1:0] ahead_o
);

  localparam int unsigned WeightBits = 8;
  localparam int unsigned UnitBits = 8;
  localparam int unsigned UnitZero = 16;
  localparam int unsigned QuantumBits = WeightBits + UnitBits;
  localparam int unsigned CreditBits = QuantumBits + 1;
  localparam int unsigned SumBits = LenBits + $clog2(Ports);
  localparam int unsigned MaxBurst = 16;
  localparam int unsigned BurstBits = $clog2(MaxBurst);
  localparam int unsigned InflightMax = Ports * (MaxBurst + 1);
  localparam int unsigned PortBits = (Ports > 1) ? $clog2(Ports) : 1;

  typedef logic signed [CreditBits-1:0] credit_t;
  typedef logic signed [CreditBits:0] wide_t;

  credit_t credit_q[Reqs];
  logic [Reqs-1:0] positive_refill;
  logic [Reqs-1:0] last_now;
  logic [Reqs-1:0] last_refill;
  logic [Reqs-1:0] last_burst;
  logic [PortBits-1:0] turn_q;
  logic [Reqs-1:0][Reqs-1:0] ahead_q;

  logic [UnitBits-1:0] unit_q;
  logic [Reqs-1:0][WeightBits-1:0] weight_q;
  logic [Reqs-1:0][QuantumBits-1:0] product_q;
  wide_t quantum_q[Reqs];
  wide_t quantum_neg_q[Reqs];
  wide_t quantum_last_q[Reqs];
  wide_t floor_q[Reqs];
  logic [Reqs-1:0] small_q;
  logic [Reqs-1:0][BurstBits-1:0] age_part_q;

  logic [Reqs-1:0] positive;
  logic [Ports-1:0] contended;
  logic [Ports-1:0] eligible;
  logic refill;
  logic [Reqs-1:0][SumBits-1:0] sum_credit;
  logic [Reqs-1:0][SumBits-1:0] sum_all;
  logic [Reqs-1:0] inflight;
  wide_t topped[Reqs];
  wide_t next_now[Reqs];
  wide_t next_refill[Reqs];

  // Quantum of weight times QUANTUM beats, a weight of 0 acting as 1 and a QUANTUM of 0 as 16.
  // The settings are registered, multiplied and bounded in three stages, so the ledger uses a
  // change from the third cycle after it and no multiplier sits on the credit path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_q <= UnitBits'(UnitZero);
      for (int unsigned r = 0; r < Reqs; r++) begin
        weight_q[r] <= WeightBits'(1);
        product_q[r] <= QuantumBits'(UnitZero);
        quantum_q[r] <= wide_t'(UnitZero);
        quantum_neg_q[r] <= -wide_t'(UnitZero);
        quantum_last_q[r] <= wide_t'(MaxBurst) - wide_t'(UnitZero);
        floor_q[r] <= -wide_t'(InflightMax);
        small_q[r] <= 1'b1;
      end
    end else begin
      unit_q <= (sw_cfg_i.quantum == '0) ? UnitBits'(UnitZero) : sw_cfg_i.quantum;
      for (int unsigned r = 0; r < Reqs; r++) begin
        weight_q[r] <= (sw_cfg_i.weight[r] == '0) ? WeightBits'(1) : sw_cfg_i.weight[r];
        product_q[r] <= QuantumBits'(weight_q[r]) * QuantumBits'(unit_q);
        quantum_q[r] <= wide_t'({1'b0, product_q[r]});
        quantum_neg_q[r] <= -wide_t'({1'b0, product_q[r]});
        quantum_last_q[r] <= wide_t'(MaxBurst) - wide_t'({1'b0, product_q[r]});
        floor_q[r]   <= (product_q[r] > QuantumBits'(InflightMax)) ?
            -wide_t'({1'b0, product_q[r]}) : -wide_t'(InflightMax);
        small_q[r] <= (product_q[r] <= QuantumBits'(MaxBurst));
      end
    end
  end

  // Credit as it stands and as a refill would leave it, compared beside the refill decision.
  // The refill flags compare the credit with bounds taken from the quantum a stage earlier, so
  // no adder sits ahead of the grant.
  for (genvar r = 0; r < Reqs; r++) begin : gen_flags
    assign topped[r] = wide_t'(credit_q[r]) + quantum_q[r];
    assign positive[r] = (credit_q[r] > credit_t'(0));
    assign positive_refill[r] = (wide_t'(credit_q[r]) > quantum_neg_q[r]);
    assign last_now[r] = (credit_q[r] <= credit_t'(MaxBurst));
    assign last_refill[r] = (wide_t'(credit_q[r]) <= quantum_last_q[r]) || small_q[r];
  end

  // a round ends when no port with two requesters waiting has one with credit left
  always_comb begin
    for (int unsigned m = 0; m < Ports; m++) begin
      logic [1:0] waiting;
      waiting = '0;
      for (int unsigned r = 0; r < Reqs; r++) begin
        if (backlog_i[m][r] && (waiting != 2'd2)) begin
          waiting = waiting + 1'b1;
        end
      end
      contended[m] = (waiting == 2'd2) && !stalled_i[m];
      eligible[m]  = (backlog_i[m] & positive) != '0;
    end
    refill = (contended != '0) && ((contended & eligible) == '0);
  end

  // charges summed per requester
  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      sum_credit[r] = '0;
      sum_all[r]    = '0;
      inflight[r]   = 1'b0;
      for (int unsigned m = 0; m < Ports; m++) begin
        if (charge_valid_i[m] && (charge_req_i[m] == ReqBits'(r))) begin
          sum_all[r] = sum_all[r] + SumBits'(charge_len_i[m]);
          if (charge_credit_i[m]) begin
            sum_credit[r] = sum_credit[r] + SumBits'(charge_len_i[m]);
            inflight[r]   = 1'b1;
          end
        end
      end
    end
  end

  // Bursts started on credit are charged in full, so that grants made on several ports before
  // the first charge lands are paid back. Bursts served without credit stop at the debt bound
  // (the floor, -max(Q, 68)), not at one quantum, because a small quantum would leave most of
  // them unpaid. The credit is then held between the floor and Q, and only a change of weight or
  // QUANTUM can take it out of those bounds. Both outcomes of the refill decision are formed
  // and bounded beside it, and the decision only selects one.
  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      next_now[r] = wide_t'(credit_q[r]) - wide_t'({1'b0, sum_all[r]});
      next_refill[r] = (positive[r] ? quantum_q[r] : topped[r]) - wide_t'({1'b0, sum_all[r]});
      if (next_now[r] < floor_q[r]) begin
        next_now[r] = floor_q[r];
      end else if (next_now[r] > quantum_q[r]) begin
        next_now[r] = quantum_q[r];
      end
      if (next_refill[r] < floor_q[r]) begin
        next_refill[r] = floor_q[r];
      end else if (next_refill[r] > quantum_q[r]) begin
        next_refill[r] = quantum_q[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else begin
      turn_q <= (turn_q == PortBits'(Ports - 1)) ? '0 : turn_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < Reqs; r++) begin
        credit_q[r] <= '0;
      end
    end else begin
      for (int unsigned r = 0; r < Reqs; r++) begin
        if (clear_i[r]) begin
          credit_q[r] <= '0;
        end else begin
          credit_q[r] <= credit_t'(refill ? next_refill[r] : next_now[r]);
        end
      end
    end
  end

  // A refill counts in the cycle it is decided. A requester's last burst of credit is shown
  // to one of the ports free to take it in this cycle, taking turns, and to none while a charge
  // on credit is on its way, which keeps two ports from spending the same last burst where they
  // have another choice.
  for (genvar r = 0; r < Reqs; r++) begin : gen_out
    logic [PortBits-1:0] holder;
    assign last_burst[r] = refill ? last_refill[r] : last_now[r];
    assign positive_o[r] = refill ? positive_refill[r] : positive[r];
    always_comb begin
      logic found;
      found  = 1'b0;
      holder = turn_q;
      for (int unsigned step = 0; step < Ports; step++) begin
        logic [PortBits:0] index;
        index = {1'b0, turn_q} + (PortBits + 1)'(step);
        if (index >= (PortBits + 1)'(Ports)) begin
          index = index - (PortBits + 1)'(Ports);
        end
        for (int unsigned m = 0; m < Ports; m++) begin
          if (!found && (index == (PortBits + 1)'(m)) && free_i[m] && backlog_i[m][r]) begin
            found  = 1'b1;
            holder = PortBits'(m);
          end
        end
      end
    end
    for (genvar m = 0; m < Ports; m++) begin : gen_port
      assign credit_o[m][r] = positive_o[r] &&
          !(last_burst[r] && (inflight[r] || (holder != PortBits'(m))));
    end
  end
  assign round_o = refill;

  // Order of the credits a refill would leave, for a port that serves without credit. It is
  // registered, so the order is a cycle old, which only shifts which unpaid burst goes first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
    end else begin
      for (int unsigned r = 0; r < Reqs; r++) begin
        for (int unsigned s = 0; s < Reqs; s++) begin
          ahead_q[r][s] <= (topped[r] > topped[s]);
        end
      end
    end
  end

  assign ahead_o = ahead_q;

  // A requester ages one step per round, but one with a quantum under a burst only once its
  // quanta since the last step reach a burst. Otherwise short rounds would age its heads before
  // its credit could pay for them, and aged heads are served in turn, not by weight.
  for (genvar r = 0; r < Reqs; r++) begin : gen_age
    logic [BurstBits:0] part_sum;
    assign part_sum = {1'b0, age_part_q[r]} + (BurstBits + 1)'(quantum_q[r][BurstBits:0]);
    assign age_o[r] = refill && (!small_q[r] || part_sum[BurstBits]);
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_part_q[r] <= '0;
      end else if (clear_i[r]) begin
        age_part_q[r] <= '0;
      end else if (refill && small_q[r]) begin
        age_part_q[r] <= part_sum[BurstBits-1:0];
      end
    end
  end

`ifndef SYNTHESIS
  localparam int unsigned MaxQuantum = (2 ** WeightBits - 1) * (2 ** UnitBits - 1);

  initial begin
    assert ((2 * MaxQuantum < 2 ** CreditBits) && (MaxQuantum + InflightMax < 2 ** (CreditBits - 1)))
    else $fatal(1, "credit too narrow for the largest quantum");
  end

  // credit after the refill and after the charges on credit, before any bound
  wide_t check_base[Reqs];
  wide_t check_paid[Reqs];
  logic [Reqs-1:0][CreditBits:0] check_quantum;
  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      check_quantum[r] = quantum_q[r];
      check_base[r] = wide_t'(credit_q[r]);
      if (refill) begin
        check_base[r] = positive[r] ? quantum_q[r] : topped[r];
      end
      check_paid[r] = check_base[r] - wide_t'({1'b0, sum_credit[r]});
    end
  end

  for (genvar r = 0; r < Reqs; r++) begin : gen_sva
    ledger_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (check_paid[r] < floor_q[r]) || (check_base[r] > quantum_q[r]) |-> $changed(
        check_quantum[r]
    ));
    // the compared flags agree with the credit after a refill
    flags_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (positive_o[r] == (check_base[r] > wide_t'(0))) &&
                     (last_burst[r] == (check_base[r] <= wide_t'(MaxBurst))));
    quantum_bounds_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (quantum_neg_q[r] == -quantum_q[r]) &&
                     (quantum_last_q[r] == wide_t'(MaxBurst) - quantum_q[r]));
    quantum_positive :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (quantum_q[r] > wide_t'(0)) && (floor_q[r] <= -wide_t'(InflightMax)));
  end
`endif

`ifndef SYNTHESIS
  // order of credit plus quantum a cycle earlier, compared at full width
  logic [Reqs-1:0][Reqs-1:0] check_ahead;
  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      for (int unsigned s = 0; s < Reqs; s++) begin
        check_ahead[r][s] = (longint'(credit_q[r]) + longint'(quantum_q[r])) >
            (longint'(credit_q[s]) + longint'(quantum_q[s]));
      end
    end
  end

  for (genvar r = 0; r < Reqs; r++) begin : gen_order_sva
    ahead_irreflexive :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !ahead_q[r][r]);
    for (genvar s = 0; s < Reqs; s++) begin : gen_other
      ahead_antisymmetric :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(ahead_q[r][s] && ahead_q[s][r]));
      // not in the cycle after one in reset, which loaded zeros
      ahead_follows_credit :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       $past(rst_ni) |-> (ahead_q[r][s] == $past(check_ahead[r][s])));
      for (genvar t = 0; t < Reqs; t++) begin : gen_third
        ahead_transitive :
        assert property (@(posedge clk_i) disable iff (!rst_ni) ahead_q[r][s] && ahead_q[s][t] |-> ahead_q[r][t]);
      end
    end
  end
`endif

endmodule
