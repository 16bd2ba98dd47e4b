module crn_tracker_grant
  import crn_pkg::*;
#(
    parameter crn_cfg_t Cfg = CrnCfgFull,
    localparam int unsigned Tags = Cfg.mem_tags,
    localparam int unsigned Reqs = Cfg.req_ports,
    localparam int unsigned HeldBits = $clog2(Cfg.req_max_tags + 1),
    localparam int unsigned FreedBits = $clog2(2 * Cfg.mem_ports + 1),
    localparam int unsigned WeightBits = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Tags-1:0] busy_i,
    input logic [Reqs-1:0] req_i,
    input logic [Reqs-1:0][FreedBits-1:0] freed_i,
    input logic [Reqs-1:0][WeightBits-1:0] weight_i,

    output logic [Reqs-1:0] gnt_o,
    output logic [Reqs-1:0][TagBits-1:0] tag_o,
    output logic [Reqs-1:0][HeldBits-1:0] held_o,
    output logic [Reqs-1:0] wait_o
);

  // the tags are searched in four groups, one free candidate each
  localparam int unsigned Groups = 4;
  localparam int unsigned GroupTags = Tags / Groups;
  localparam int unsigned RankBits = $clog2(Groups + 1);
  localparam int unsigned ReqIdxBits = (Reqs > 1) ? $clog2(Reqs) : 1;
  localparam logic [HeldBits-1:0] HeldMax = HeldBits'(Cfg.req_max_tags);
  localparam int unsigned ProductBits = HeldBits + WeightBits;

  logic [Groups-1:0] cand_valid;
  logic [Groups-1:0][TagBits-1:0] cand_tag;
  logic [Groups-1:0][RankBits-1:0] cand_pos;
  logic [RankBits-1:0] cand_count;

  logic [Reqs-1:0][HeldBits-1:0] held_q;
  logic [Reqs-1:0] wait_q;
  logic [ReqIdxBits-1:0] next_q;
  logic [ReqIdxBits-1:0] next_d;
  logic [Reqs-1:0][ReqIdxBits-1:0] distance;
  logic [Reqs-1:0][Reqs-1:0] ahead;
  logic [Reqs-1:0] eligible;
  logic [Reqs-1:0][RankBits-1:0] rank;
  logic [Reqs-1:0] later_served;
  logic [Reqs-1:0][WeightBits-1:0] weight;
  logic [Reqs-1:0][Reqs-1:0][ProductBits-1:0] product;
  logic [Reqs-1:0][Reqs-1:0] lighter_q;
  logic [Reqs-1:0][Reqs-1:0] level_q;

  // one free candidate per group, lowest index first
  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      cand_valid[g] = 1'b0;
      cand_tag[g]   = '0;
      for (int i = GroupTags - 1; i >= 0; i--) begin
        if (!busy_i[g*GroupTags+i]) begin
          cand_valid[g] = 1'b1;
          cand_tag[g]   = TagBits'(g * GroupTags + i);
        end
      end
    end
  end

  // position of each candidate among the valid ones
  always_comb begin
    cand_count = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      cand_pos[g] = cand_count;
      cand_count  = cand_count + RankBits'(cand_valid[g]);
    end
  end

  // held / weight compared as held[s] * weight[r] against held[r] * weight[s], weight 0 acting as 1
  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      weight[r] = (weight_i[r] == '0) ? WeightBits'(1) : weight_i[r];
    end
    for (int unsigned s = 0; s < Reqs; s++) begin
      for (int unsigned r = 0; r < Reqs; r++) begin
        product[s][r] = ProductBits'(held_q[s]) * ProductBits'(weight[r]);
      end
    end
  end

  // The ratios are registered to keep the multipliers out of the grant path, so the order of a
  // cycle follows the held counts and weights of the cycle before.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lighter_q <= '0;
      level_q   <= '1;
    end else begin
      for (int unsigned s = 0; s < Reqs; s++) begin
        for (int unsigned r = 0; r < Reqs; r++) begin
          lighter_q[s][r] <= product[s][r] < product[r][s];
          level_q[s][r]   <= product[s][r] == product[r][s];
        end
      end
    end
  end

  // order of service: smallest ratio first, ties in round-robin order from next_q
  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      eligible[r] = req_i[r] && (held_q[r] < HeldMax);
      if (ReqIdxBits'(r) >= next_q) begin
        distance[r] = ReqIdxBits'(r) - next_q;
      end else begin
        distance[r] = ReqIdxBits'(r + Reqs - 32'(next_q));
      end
    end
    for (int unsigned r = 0; r < Reqs; r++) begin
      for (int unsigned s = 0; s < Reqs; s++) begin
        ahead[s][r] = (s != r) && (lighter_q[s][r] ||
                                   (level_q[s][r] && (distance[s] < distance[r])));
      end
    end
    for (int unsigned r = 0; r < Reqs; r++) begin
      rank[r] = '0;
      for (int unsigned s = 0; s < Reqs; s++) begin
        rank[r] = rank[r] + RankBits'(eligible[s] && ahead[s][r]);
      end
    end
  end

  // the requester of rank k takes the k-th candidate
  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      gnt_o[r] = eligible[r] && (rank[r] < cand_count);
      tag_o[r] = '0;
      for (int unsigned g = 0; g < Groups; g++) begin
        if (cand_valid[g] && (cand_pos[g] == rank[r])) begin
          tag_o[r] = cand_tag[g];
        end
      end
    end
  end

  // the round-robin pointer moves past the last requester served
  always_comb begin
    next_d = next_q;
    for (int unsigned r = 0; r < Reqs; r++) begin
      later_served[r] = 1'b0;
      for (int unsigned s = 0; s < Reqs; s++) begin
        later_served[r] = later_served[r] || (gnt_o[s] && ahead[r][s]);
      end
      if (gnt_o[r] && !later_served[r]) begin
        next_d = (r == Reqs - 1) ? '0 : ReqIdxBits'(r + 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      next_q <= '0;
    end else begin
      for (int unsigned r = 0; r < Reqs; r++) begin
        held_q[r] <= held_q[r] + HeldBits'(gnt_o[r]) - HeldBits'(freed_i[r]);
      end
      next_q <= next_d;
    end
  end

  // requesters held back by the tags, at their cap or not
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q <= req_i & ~gnt_o;
    end
  end

  assign held_o = held_q;
  assign wait_o = wait_q;

`ifndef SYNTHESIS
  initial begin
    assert (Tags % Groups == 0 && Tags <= 2 ** TagBits)
    else $fatal(1, "tag count must be a multiple of %0d and fit the tag number", Groups);
    assert (Reqs <= Groups)
    else $fatal(1, "more requesters than tag candidates");
  end

  for (genvar r = 0; r < Reqs; r++) begin : gen_req_checks
    held_within_cap :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_q[r] <= HeldMax);
    no_free_beyond_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(freed_i[r]) <= 32'(held_q[r]) + 32'(gnt_o[r]));
    granted_tag_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_o[r] |->
        (busy_i & (Tags'(1) << tag_o[r])) == '0);
    for (genvar s = r + 1; s < Reqs; s++) begin : gen_pair
      order_total :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(
          {lighter_q[r][s], lighter_q[s][r], level_q[r][s]}
      ) && (level_q[r][s] == level_q[s][r]));
      granted_tags_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          gnt_o[r] && gnt_o[s] |-> tag_o[r] != tag_o[s]);
    end
  end

  progress_when_tag_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|eligible) && !(&busy_i) |-> |gnt_o);
`endif

endmodule
