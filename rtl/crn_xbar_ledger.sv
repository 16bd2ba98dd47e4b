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
    // only the weights are read here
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
    output logic                       round_o
);

  localparam int unsigned WeightBits = 8;
  localparam int unsigned QuantumShift = 4;
  localparam int unsigned CreditBits = WeightBits + QuantumShift + 2;
  localparam int unsigned SumBits = LenBits + $clog2(Ports);
  localparam int unsigned MaxBurst = 16;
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

  wide_t quantum[Reqs];
  wide_t debt_max[Reqs];
  logic [Reqs-1:0] positive;
  logic [Ports-1:0] contended;
  logic [Ports-1:0] eligible;
  logic refill;
  logic [Reqs-1:0][SumBits-1:0] sum_credit;
  logic [Reqs-1:0][SumBits-1:0] sum_free;
  logic [Reqs-1:0] inflight;
  wide_t base[Reqs];
  wide_t paid[Reqs];
  wide_t floor[Reqs];
  wide_t charged[Reqs];
  wide_t bounded[Reqs];

  // quantum of 16 beats per unit of weight, weight 0 acting as 1
  for (genvar r = 0; r < Reqs; r++) begin : gen_quantum
    logic [WeightBits-1:0] weight;
    assign weight = (sw_cfg_i.weight[r] == '0) ? WeightBits'(1) : sw_cfg_i.weight[r];
    assign quantum[r] = wide_t'({weight, {QuantumShift{1'b0}}});
    assign debt_max[r] = (quantum[r] > wide_t'(InflightMax)) ? quantum[r] : wide_t'(InflightMax);
    // credit as it stands and as a refill would leave it, compared beside the refill decision
    assign positive[r] = (credit_q[r] > credit_t'(0));
    assign positive_refill[r] = (wide_t'(credit_q[r]) > -quantum[r]);
    assign last_now[r] = (credit_q[r] <= credit_t'(MaxBurst));
    assign last_refill[r] = (wide_t'(credit_q[r]) <= wide_t'(MaxBurst) - quantum[r]) ||
        (quantum[r] <= wide_t'(MaxBurst));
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
      sum_free[r]   = '0;
      inflight[r]   = 1'b0;
      for (int unsigned m = 0; m < Ports; m++) begin
        if (charge_valid_i[m] && (charge_req_i[m] == ReqBits'(r))) begin
          if (charge_credit_i[m]) begin
            sum_credit[r] = sum_credit[r] + SumBits'(charge_len_i[m]);
            inflight[r]   = 1'b1;
          end else begin
            sum_free[r] = sum_free[r] + SumBits'(charge_len_i[m]);
          end
        end
      end
    end
  end

  // Bursts started on credit are charged in full, so that grants made on several ports before
  // the first charge lands are paid back. Bursts served without credit stop at the debt bound,
  // not at one quantum, because a small quantum would leave most of them unpaid. Only a change
  // of weight can take the credit out of its bounds.
  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      base[r] = wide_t'(credit_q[r]);
      if (refill) begin
        base[r] = base[r] + quantum[r];
        if (base[r] > quantum[r]) begin
          base[r] = quantum[r];
        end
      end
      paid[r] = base[r] - wide_t'({1'b0, sum_credit[r]});
      floor[r] = (paid[r] < -debt_max[r]) ? paid[r] : -debt_max[r];
      charged[r] = paid[r] - wide_t'({1'b0, sum_free[r]});
      if (charged[r] < floor[r]) begin
        charged[r] = floor[r];
      end
      bounded[r] = charged[r];
      if (bounded[r] < -debt_max[r]) begin
        bounded[r] = -debt_max[r];
      end else if (bounded[r] > quantum[r]) begin
        bounded[r] = quantum[r];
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
        credit_q[r] <= clear_i[r] ? credit_t'(0) : credit_t'(bounded[r]);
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

`ifndef SYNTHESIS
  for (genvar r = 0; r < Reqs; r++) begin : gen_sva
    ledger_no_wrap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (charged[r] >= -(wide_t'(1) <<< (CreditBits - 1))) &&
                     (charged[r] < (wide_t'(1) <<< (CreditBits - 1))));
    ledger_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (charged[r] != bounded[r]) |-> $changed(
        sw_cfg_i.weight[r]
    ));
    // the compared flags agree with the credit after a refill
    flags_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (positive_o[r] == (base[r] > wide_t'(0))) &&
                     (last_burst[r] == (base[r] <= wide_t'(MaxBurst))));
  end
`endif

endmodule
