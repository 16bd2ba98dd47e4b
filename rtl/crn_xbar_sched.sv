module crn_xbar_sched
  import crn_pkg::*;
#(
    parameter crn_cfg_t Cfg = CrnCfgFull,
    localparam int unsigned Contexts = Cfg.port_max_circuits,
    localparam int unsigned Reqs = Cfg.req_ports,
    localparam int unsigned LenBits = 5,
    localparam int unsigned BacklogBits = crn_backlog_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // circuits
    input crn_circ_ctx_t [Contexts-1:0]                  ctx_i,
    input logic                                          cal_valid_i,
    input logic                                          cal_ctx_i,
    input logic          [Contexts-1:0]                  circ_ready_i,
    input logic          [Contexts-1:0][    LenBits-1:0] circ_len_i,
    input logic          [Contexts-1:0][BacklogBits-1:0] circ_backlog_i,
    input logic          [Contexts-1:0]                  circ_shared_i,

    // requester queue heads
    input  logic         [Reqs-1:0] head_valid_i,
    input  crn_mem_cmd_t [Reqs-1:0] head_cmd_i,
    output logic         [Reqs-1:0] pop_o,
    input  logic         [Reqs-1:0] held_i,

    // grant to the memory bridge
    output logic       grant_valid_o,
    output crn_grant_t grant_o,
    input  logic       grant_ready_i,

    // shared ledger
    input  logic [   Reqs-1:0]           credit_i,
    input  logic [   Reqs-1:0]           positive_i,
    input  logic                         round_i,
    input  logic [   Reqs-1:0]           age_i,
    input  logic [   Reqs-1:0][Reqs-1:0] ahead_i,
    output logic                         charge_valid_o,
    output logic                         charge_credit_o,
    output logic [ReqBits-1:0]           charge_req_o,
    output logic [LenBits-1:0]           charge_len_o,
    output logic [   Reqs-1:0]           backlog_o,
    output logic                         stalled_o,
    output logic                         free_o
);

  // The bucket is held plus a margin, so that a circuit may go up to CreditMargin beats below
  // zero. A burst then goes once it has formed instead of waiting for its last few beats of
  // credit, which keeps the reader lag inside the stall budget of the segment buffer.
  localparam int unsigned CreditMargin = 4;
  localparam int unsigned BucketBits = $clog2(Cfg.bucket_beats + CreditMargin + 1);
  localparam logic [BucketBits-1:0] BucketZero = BucketBits'(CreditMargin);
  localparam logic [BucketBits-1:0] BucketMax = BucketBits'(Cfg.bucket_beats + CreditMargin);
  localparam int unsigned WaitBits = LenBits - 1;
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleBits = $clog2(SettleCycles + 1);
  localparam logic [BacklogBits-1:0] FullBurst = BacklogBits'(MaxBurstBeats);
  localparam int unsigned AgeRounds = 16;
  localparam int unsigned AgeBits = $clog2(AgeRounds + 1);
  localparam int unsigned PopHold = 4;
  localparam int unsigned PopHoldBits = $clog2(PopHold + 1);
  localparam int unsigned RecentCycles = 1023;
  localparam int unsigned RecentBits = $clog2(RecentCycles + 1);
  localparam int unsigned StallCycles = 16;
  localparam int unsigned StallBits = $clog2(StallCycles + 1);

  // first set bit of mask at or after start, wrapping
  function automatic logic [ReqBits:0] first_from(input logic [Reqs-1:0] mask,
                                                  input logic [ReqBits-1:0] start);
    logic [ReqBits:0] result;
    result = '0;
    for (int unsigned step = 0; step < Reqs; step++) begin
      logic [ReqBits:0] index;
      index = {1'b0, start} + (ReqBits + 1)'(step);
      if (index >= (ReqBits + 1)'(Reqs)) begin
        index = index - (ReqBits + 1)'(Reqs);
      end
      for (int unsigned r = 0; r < Reqs; r++) begin
        if (!result[ReqBits] && (index == (ReqBits + 1)'(r)) && mask[r]) begin
          result = {1'b1, ReqBits'(r)};
        end
      end
    end
    return result;
  endfunction

  logic [Contexts-1:0][BucketBits-1:0] bucket_q;
  logic [WaitBits-1:0] wait_q;
  logic offer_q;
  crn_grant_t offer_grant_q;
  logic [ReqBits-1:0] offer_req_q;
  logic tie_q;
  logic [ReqBits-1:0] last_req_q;
  logic [Reqs-1:0][AgeBits-1:0] age_q;
  logic [Reqs-1:0][PopHoldBits-1:0] hold_q;
  logic [Reqs-1:0][RecentBits-1:0] recent_q;
  logic [StallBits-1:0] stall_q;
  logic charge_valid_q;
  logic charge_credit_q;
  logic [ReqBits-1:0] charge_req_q;
  logic [LenBits-1:0] charge_len_q;

  logic [Contexts-1:0] circ_eligible;
  logic circ_pick;
  logic circ_tie;
  logic [Contexts-1:0][SettleBits-1:0] settle_q;
  logic [Contexts-1:0] backlog_full_q;
  logic [Contexts-1:0] backlog_more_q;
  logic [Contexts-1:0] circ_may_settle;
  logic [Contexts-1:0] settle_last_q;
  logic [Contexts-1:0] settle_shown_q;
  logic [Contexts-1:0] circ_hold_req;
  logic [Contexts-1:0] circ_offerable;
  logic [Reqs-1:0] backlogged;
  logic [Reqs-1:0] aged;
  logic [Reqs-1:0] with_credit;
  logic [Reqs-1:0] with_positive;
  logic [ReqBits-1:0] next_req;
  logic [ReqBits:0] pick_aged;
  logic [ReqBits:0] pick_credit;
  logic [ReqBits:0] pick_positive;
  logic [Reqs-1:0] leading;
  logic [ReqBits:0] pick_any;
  logic [ReqBits-1:0] req_pick;
  crn_mem_cmd_t pick_cmd;
  logic pick_has_credit;

  logic can_offer;
  logic decide_valid;
  crn_grant_t decide_grant;
  logic handshake;
  logic [ReqBits-1:0] grant_req;
  logic [LenBits-1:0] grant_len;
  logic [Reqs-1:0] others;

  // circuit eligibility, larger backlog first, ties alternate
  for (genvar c = 0; c < Contexts; c++) begin : gen_eligible
    assign circ_eligible[c] = ctx_i[c].valid && circ_ready_i[c] && (circ_len_i[c] != '0) &&
        (bucket_q[c] >= BucketBits'(circ_len_i[c]));
  end

  // The bridge shows no burst of a context for three cycles after its grant. While the context
  // then has a full burst waiting, more than the other context and the credit for it, the other
  // context is not offered, so that a short burst does not hand the larger backlog's turn to the
  // other circuit for up to 16 cycles. Requester bursts are held back too, but only while the
  // context showed its burst in the first cycle after its last such wait. A context whose stream
  // has another context never waits: the contexts of a stream share its segment buffer's read
  // port, so its next burst often forms late, and the port would idle. The rule is formed from
  // registers alone, with the backlogs compared a cycle ahead, so that the circuit inputs stay
  // off the grant path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_full_q <= '0;
      backlog_more_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        backlog_full_q[c] <= circ_backlog_i[c] >= FullBurst;
        backlog_more_q[c] <= circ_backlog_i[c] > circ_backlog_i[1-c];
      end
    end
  end

  for (genvar c = 0; c < Contexts; c++) begin : gen_settling
    assign circ_may_settle[c] = (settle_q[c] != '0) && !circ_shared_i[c] && backlog_full_q[c] &&
        backlog_more_q[c] && (bucket_q[c] >= BucketBits'(MaxBurstBeats));
    assign circ_hold_req[c] = circ_may_settle[c] && settle_shown_q[c];
    assign circ_offerable[c] = circ_eligible[c] && !circ_may_settle[1-c];
  end

  // whether each context showed its burst right after the window of its last wait
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_last_q  <= '0;
      settle_shown_q <= '1;
    end else begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        settle_last_q[c] <= circ_may_settle[c] && (settle_q[c] == SettleBits'(1));
        if (settle_last_q[c]) begin
          settle_shown_q[c] <= circ_ready_i[c];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        if (handshake && grant_o.circuit && (grant_o.ctx == 1'(c))) begin
          settle_q[c] <= SettleBits'(SettleCycles);
        end else if (settle_q[c] != '0) begin
          settle_q[c] <= settle_q[c] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    circ_tie  = 1'b0;
    circ_pick = circ_offerable[1];
    if (circ_offerable[0] && circ_offerable[1]) begin
      if (circ_backlog_i[0] > circ_backlog_i[1]) begin
        circ_pick = 1'b0;
      end else if (circ_backlog_i[1] > circ_backlog_i[0]) begin
        circ_pick = 1'b1;
      end else begin
        circ_tie  = 1'b1;
        circ_pick = tie_q;
      end
    end
  end

  // requester choice: aged heads, then the current requester while it has credit, then one
  // whose last credit is being charged elsewhere, then any
  for (genvar r = 0; r < Reqs; r++) begin : gen_req
    assign backlogged[r] = head_valid_i[r] || (hold_q[r] != '0);
    assign aged[r] = head_valid_i[r] && (age_q[r] == AgeBits'(AgeRounds));
    assign with_credit[r] = head_valid_i[r] && credit_i[r];
    assign with_positive[r] = head_valid_i[r] && positive_i[r];
  end

  // without credit, the heads whose credit after a refill no other head exceeds
  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      leading[r] = head_valid_i[r];
      for (int unsigned s = 0; s < Reqs; s++) begin
        if (head_valid_i[s] && ahead_i[s][r]) begin
          leading[r] = 1'b0;
        end
      end
    end
  end

  // a new round starts after the requester served last
  assign next_req = (last_req_q == ReqBits'(Reqs - 1)) ? '0 : last_req_q + 1'b1;
  assign pick_aged = first_from(aged, next_req);
  assign pick_credit = first_from(with_credit, round_i ? next_req : last_req_q);
  assign pick_positive = first_from(with_positive, round_i ? next_req : last_req_q);
  assign pick_any = first_from(leading, next_req);

  always_comb begin
    if (pick_aged[ReqBits]) begin
      req_pick = pick_aged[ReqBits-1:0];
    end else if (pick_credit[ReqBits]) begin
      req_pick = pick_credit[ReqBits-1:0];
    end else if (pick_positive[ReqBits]) begin
      req_pick = pick_positive[ReqBits-1:0];
    end else begin
      req_pick = pick_any[ReqBits-1:0];
    end
    pick_cmd = '0;
    pick_has_credit = 1'b0;
    for (int unsigned r = 0; r < Reqs; r++) begin
      if (req_pick == ReqBits'(r)) begin
        pick_cmd = head_cmd_i[r];
        pick_has_credit = positive_i[r];
      end
    end
  end

  // one burst at a time
  assign can_offer = !offer_q && (wait_q == '0);

  always_comb begin
    decide_grant = '0;
    if (circ_offerable != '0) begin
      decide_grant.circuit = 1'b1;
      decide_grant.ctx = circ_pick;
    end else begin
      decide_grant.cmd = pick_cmd;
    end
    decide_valid = can_offer &&
        ((circ_offerable != '0) || ((head_valid_i != '0) && (circ_hold_req == '0)));
  end

  assign grant_valid_o = offer_q || decide_valid;
  assign grant_o = offer_q ? offer_grant_q : decide_grant;
  assign grant_req = offer_q ? offer_req_q : req_pick;
  assign handshake = grant_valid_o && grant_ready_i;
  assign grant_len = grant_o.circuit ? circ_len_i[grant_o.ctx] :
      LenBits'({1'b0, grant_o.cmd.len} + 1'b1);

  for (genvar r = 0; r < Reqs; r++) begin : gen_pop
    assign pop_o[r] = handshake && !grant_o.circuit && (grant_req == ReqBits'(r));
  end

  // A burst is charged when it is first offered, so that its credit cannot be spent again on
  // another port while the offer waits out a stall. It is charged only while another requester
  // waits at this port. A requester held back by its tags or reorder slots that was backlogged
  // here within the last RecentCycles also counts as waiting, because its next bursts are kept
  // out of the queue by the bursts it has in flight, not by a lack of demand.
  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      others[r] = (backlogged[r] || (held_i[r] && (recent_q[r] != '0))) &&
          (req_pick != ReqBits'(r));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      offer_q <= 1'b0;
      offer_grant_q <= '0;
      offer_req_q <= '0;
      tie_q <= 1'b0;
      last_req_q <= '0;
      charge_valid_q <= 1'b0;
      charge_credit_q <= 1'b0;
      charge_req_q <= '0;
      charge_len_q <= '0;
    end else begin
      if (handshake) begin
        wait_q <= WaitBits'(grant_len - 1'b1);
      end else if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end

      if (handshake) begin
        offer_q <= 1'b0;
      end else if (decide_valid) begin
        offer_q <= 1'b1;
        offer_grant_q <= decide_grant;
        offer_req_q <= req_pick;
      end

      if (decide_valid && decide_grant.circuit && circ_tie) begin
        tie_q <= !circ_pick;
      end
      if (decide_valid && !decide_grant.circuit) begin
        last_req_q <= req_pick;
      end else if (round_i) begin
        last_req_q <= next_req;
      end

      charge_valid_q <= decide_valid && !decide_grant.circuit && (others != '0);
      charge_credit_q <= pick_has_credit;
      charge_req_q <= req_pick;
      charge_len_q <= LenBits'({1'b0, pick_cmd.len} + 1'b1);
    end
  end

  // credit buckets
  for (genvar c = 0; c < Contexts; c++) begin : gen_bucket
    logic slot;
    logic [BucketBits:0] filled;
    logic [BucketBits-1:0] capped;
    logic [BucketBits-1:0] spent;

    assign slot = cal_valid_i && (cal_ctx_i == 1'(c));
    assign filled = {1'b0, bucket_q[c]} + (BucketBits + 1)'(slot);
    assign capped = (filled > {1'b0, BucketMax}) ? BucketMax : filled[BucketBits-1:0];
    assign spent = (handshake && grant_o.circuit && (grant_o.ctx == 1'(c))) ?
        BucketBits'(circ_len_i[c]) : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bucket_q[c] <= BucketZero;
      end else if (!ctx_i[c].valid) begin
        bucket_q[c] <= BucketZero;
      end else begin
        bucket_q[c] <= (capped > spent) ? capped - spent : '0;
      end
    end
  end

  // head ages in ledger steps, backlog held across a pop, and recent backlog
  for (genvar r = 0; r < Reqs; r++) begin : gen_age
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q[r]    <= '0;
        hold_q[r]   <= '0;
        recent_q[r] <= '0;
      end else begin
        if (!head_valid_i[r] || pop_o[r]) begin
          age_q[r] <= '0;
        end else if (age_i[r] && (age_q[r] != AgeBits'(AgeRounds))) begin
          age_q[r] <= age_q[r] + 1'b1;
        end
        if (pop_o[r]) begin
          hold_q[r] <= PopHoldBits'(PopHold);
        end else if (hold_q[r] != '0) begin
          hold_q[r] <= hold_q[r] - 1'b1;
        end
        if (backlogged[r]) begin
          recent_q[r] <= RecentBits'(RecentCycles);
        end else if (recent_q[r] != '0) begin
          recent_q[r] <= recent_q[r] - 1'b1;
        end
      end
    end
  end

  // a port held off for a while does not delay the ledger's rounds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if (grant_ready_i) begin
      stall_q <= '0;
    end else if (stall_q != StallBits'(StallCycles)) begin
      stall_q <= stall_q + 1'b1;
    end
  end

  assign stalled_o = (stall_q == StallBits'(StallCycles));
  // The ledger hears of a free port from registers alone, so that no path runs from one port's
  // circuit inputs through the ledger to another port's grant. A port with a settling context
  // counts as busy, so a port shown free offers to a requester head.
  assign free_o = can_offer && (circ_may_settle == '0);
  assign backlog_o = backlogged;
  assign charge_valid_o = charge_valid_q;
  assign charge_credit_o = charge_credit_q;
  assign charge_req_o = charge_req_q;
  assign charge_len_o = charge_len_q;

`ifndef SYNTHESIS
  initial begin
    assert (Contexts == 2)
    else $fatal(1, "two circuit contexts per memory port expected");
  end

  // grant handshake and the queue and bridge sides of it
  grant_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o && !grant_ready_i |=>
                   grant_valid_o && $stable(
      grant_o
  ));
  head_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o && !grant_o.circuit |->
                   head_valid_i[grant_req]);
  circuit_covered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handshake && grant_o.circuit |->
                   bucket_q[grant_o.ctx] >= BucketBits'(circ_len_i[grant_o.ctx]));
  pop_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pop_o));
  any_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_any[ReqBits] == (head_valid_i != '0));
  free_offers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_o && (head_valid_i != '0) |->
                   grant_valid_o);
  settle_blocks_other :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decide_valid && decide_grant.circuit |-> !circ_may_settle[!decide_grant.ctx]);
  settle_holds_requesters :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decide_valid && !decide_grant.circuit |-> (circ_hold_req == '0));
  for (genvar c = 0; c < Contexts; c++) begin : gen_bucket_sva
    settle_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (circ_may_settle[c] &&
                      !(handshake && grant_o.circuit && (grant_o.ctx == 1'(c)))) [* SettleCycles]
                     |=> !circ_may_settle[c]);
    circuit_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     offer_q && grant_o.circuit && (grant_o.ctx == 1'(c)) |->
                     ctx_i[c].valid && circ_ready_i[c] && $stable(
        circ_len_i[c]
    ));
    bucket_capped :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bucket_q[c] <= BucketMax);
  end
`endif

endmodule
