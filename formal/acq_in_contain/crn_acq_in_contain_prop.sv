module crn_acq_in_contain_prop #(
    parameter int unsigned First = 0,
    parameter int unsigned Last  = 4
) (
    input logic clk_i,

    input logic                                           link_valid_i,
    input logic                   [crn_pkg::DataBits-1:0] link_data_i,
    input crn_pkg::crn_acq_side_t                         link_side_i,
    input logic                                           resp_ready_i,
    input logic                   [                  2:0] event_ready_i,
    input logic                   [                  3:0] pace_grant_i,
    input logic                                           bulk_ready_i,
    input logic                                           bar_pop_i,
    input logic                                           bar_free_i,
    input logic                                           contain_pop_i,

    input logic fence_rise_i,
    input logic clear_start_i,
    input logic clear_end_i
);

  import crn_pkg::*;

  localparam crn_cfg_t Cfg = CrnCfgReduced;
  localparam int unsigned Classes = 5;
  localparam int unsigned CountBits = 8;

  // reset in the first cycle only, credits advertised from the first cycle after it
  logic rst_ni;
  logic started_q = 1'b0;
  logic live_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    live_q <= started_q;
  end

  assign rst_ni = started_q;

  logic fence;
  logic clear;

  crn_containment_driver u_containment (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fence_rise_i (fence_rise_i),
      .clear_start_i(clear_start_i),
      .clear_end_i  (clear_end_i),
      .fence_o      (fence),
      .clear_o      (clear),
      .fence_q_o    (),
      .clear_q_o    (),
      .fenced_q_o   (),
      .cleared_q_o  ()
  );

  // switch side within its own rules
  crn_acq_credit_t link_credit;
  logic [3:0] pace_req;
  logic [3:0] pace_grant;
  logic bar_pop;
  logic bar_free;
  logic contain_due;
  logic contain_pop;

  assign pace_grant = pace_grant_i & pace_req;
  assign bar_pop = bar_pop_i && dut.bar_valid;
  assign bar_free = bar_free_i && (dut.bar_placed_q != '0);
  assign contain_pop = contain_pop_i && contain_due;

  crn_acq_in_link #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_valid_i  (link_valid_i),
      .link_data_i   (link_data_i),
      .link_side_i   (link_side_i),
      .link_credit_o (link_credit),
      .resp_valid_o  (),
      .resp_msg_o    (),
      .resp_ready_i  (resp_ready_i),
      .event_valid_o (),
      .event_msg_o   (),
      .event_ready_i (event_ready_i),
      .pace_req_o    (pace_req),
      .pace_grant_i  (pace_grant),
      .bulk_valid_o  (),
      .bulk_data_o   (),
      .bulk_mark_o   (),
      .bulk_trig_id_o(),
      .bulk_ready_i  (bulk_ready_i),
      .bar_due_o     (),
      .bar_stop_o    (),
      .bar_tag_o     (),
      .bar_pop_i     (bar_pop),
      .bar_free_i    (bar_free),
      .stat_o        (),
      .fence_i       (fence),
      .clear_i       (clear),
      .contain_due_o (contain_due),
      .contain_pop_i (contain_pop)
  );

  // class order: bulk, barrier, event host, event pe0, event pe1
  logic [Classes-1:0] pulse;
  logic [Classes-1:0] send;
  logic [Classes-1:0] spend;
  logic [Classes-1:0] taken_q;
  logic [CountBits-1:0] held_q[Classes];
  logic [CountBits-1:0] dropped_q[Classes];
  logic [CountBits-1:0] advert_q[Classes];
  logic [CountBits-1:0] since_q[Classes];
  logic [CountBits-1:0] stored[Classes];
  logic [CountBits-1:0] owed[Classes];
  logic [CountBits-1:0] total[Classes];
  logic [CountBits-1:0] pending[Classes];
  logic [CountBits-1:0] full[Classes];

  function automatic logic [CountBits-1:0] credits(int unsigned index);
    case (index)
      0: return CountBits'(Cfg.bulk_credits);
      1: return CountBits'(Cfg.barrier_credits);
      default: return CountBits'(Cfg.event_credits);
    endcase
  endfunction

  assign pulse = {
    link_credit.event_pe1,
    link_credit.event_pe0,
    link_credit.event_host,
    link_credit.barrier,
    link_credit.bulk
  };

  // The module may send any flit in any cycle. A flit uses a credit when the module holds one,
  // counting a pulse of the same cycle, and one sent without a credit is an overflow that the
  // switch drops.
  always_comb begin
    send[0] = link_valid_i && !link_side_i.ctl;
    for (int unsigned index = 1; index < Classes; index++) begin
      send[index] = link_valid_i && link_side_i.ctl && (link_side_i.cls == 3'(index));
    end
    for (int unsigned index = 0; index < Classes; index++) begin
      spend[index] = send[index] && ((held_q[index] != '0) || pulse[index]);
    end
  end

  // The module is in reset while the clear lasts, so it holds no credit after it. A flit sent
  // while fenced spends a module credit that the switch never sees, and the clear writes it off.
  // The first credits after the reset or a clear are the advertisement.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      for (int unsigned index = 0; index < Classes; index++) begin
        held_q[index] <= '0;
        dropped_q[index] <= '0;
        advert_q[index] <= credits(index);
        since_q[index] <= '0;
      end
    end else if (clear) begin
      taken_q <= '0;
      for (int unsigned index = 0; index < Classes; index++) begin
        held_q[index] <= '0;
        dropped_q[index] <= '0;
        advert_q[index] <= credits(index);
        since_q[index] <= '0;
      end
    end else begin
      taken_q <= spend & {Classes{!fence}};
      for (int unsigned index = 0; index < Classes; index++) begin
        held_q[index] <= held_q[index] + CountBits'(pulse[index]) - CountBits'(spend[index]);
        dropped_q[index] <= dropped_q[index] + CountBits'(spend[index] && fence);
        if (pulse[index] && (advert_q[index] != '0)) begin
          advert_q[index] <= advert_q[index] - 1'b1;
        end
        if (spend[index] && !fence && (since_q[index] != credits(index))) begin
          since_q[index] <= since_q[index] + 1'b1;
        end
      end
    end
  end

  // entries and owed credits inside the receiver, the advertisement not yet sent included
  always_comb begin
    stored[0] = CountBits'(dut.bulk_count);
    owed[0]   = CountBits'(dut.bulk_owed_q);
    stored[1] = CountBits'(dut.bar_count) + CountBits'(dut.bar_placed_q);
    for (int unsigned index = 2; index < Classes; index++) begin
      stored[index] = CountBits'(dut.event_count[index-2]);
    end
    for (int unsigned index = 1; index < Classes; index++) begin
      owed[index] = CountBits'(dut.paced_owed_q[index-1]) +
          CountBits'(dut.paced_advert_q[index-1]) + CountBits'(dut.paced_grant_q[index-1]);
    end
    for (int unsigned index = 0; index < Classes; index++) begin
      full[index] = credits(index);
      total[index] = held_q[index] + CountBits'(taken_q[index]) + stored[index] + owed[index] +
          dropped_q[index];
      pending[index] = CountBits'(taken_q[index]) + stored[index] + owed[index] - advert_q[index];
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned index = First; index <= Last; index++) begin
        // the full count is advertised again, one credit a cycle from the first cycle of the
        // bring-up, and the module holds all of it once the switch holds nothing
        assert (!live_q || fence || (advert_q[index] == '0) || pulse[index]);
        assert (fence || taken_q[index] || (stored[index] != '0) || (owed[index] != '0) ||
                (held_q[index] == full[index]));
        // no credit while fenced, and after the clear the switch owes credits only for flits
        // taken since
        assert (!(fence && pulse[index]));
        assert (pending[index] <= since_q[index]);
        // every credit held, in flight, stored, owed or written off by the fence, exactly once
        assert (total[index] == full[index]);
      end
    end
  end
`else
  for (genvar index = 0; index < Classes; index++) begin : gen_sva
    readvertised_in_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        live_q && !fence && advert_q[index] != '0 |-> pulse[index]);
    full_count_after_bring_up :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !fence && !taken_q[index] && stored[index] == '0 && owed[index] == '0 |->
        held_q[index] == full[index]);
    no_credit_while_fenced :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fence |-> !pulse[index]);
    owed_only_since_bring_up :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pending[index] <= since_q[index]);
    credits_conserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni) total[index] == full[index]);
  end
`endif

endmodule
