module crn_acq_in_credit_prop (
    input logic clk_i,

    input logic                                           link_valid_i,
    input logic                   [crn_pkg::DataBits-1:0] link_data_i,
    input crn_pkg::crn_acq_side_t                         link_side_i,
    input logic                                           resp_ready_i,
    input logic                   [                  2:0] event_ready_i,
    input logic                   [                  3:0] pace_grant_i,
    input logic                                           bulk_ready_i,
    input logic                                           bar_pop_i,
    input logic                                           bar_free_i
);

  import crn_pkg::*;

  localparam crn_cfg_t Cfg = CrnCfgReduced;
  localparam int unsigned Classes = 5;
  localparam int unsigned CountBits = 8;

  // reset in the first cycle only
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  crn_acq_credit_t link_credit;
  logic resp_valid;
  crn_ctl_msg_t resp_msg;
  logic [2:0] event_valid;
  crn_ctl_msg_t [2:0] event_msg;
  logic [3:0] pace_req;
  logic bulk_valid;
  logic [DataBits-1:0] bulk_data;
  logic bulk_mark;
  logic [TrigIdBits-1:0] bulk_trig_id;
  logic bar_due;
  logic bar_stop;
  logic [MsgTagBits-1:0] bar_tag;

  crn_acq_in_link #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_valid_i  (link_valid_i),
      .link_data_i   (link_data_i),
      .link_side_i   (link_side_i),
      .link_credit_o (link_credit),
      .resp_valid_o  (resp_valid),
      .resp_msg_o    (resp_msg),
      .resp_ready_i  (resp_ready_i),
      .event_valid_o (event_valid),
      .event_msg_o   (event_msg),
      .event_ready_i (event_ready_i),
      .pace_req_o    (pace_req),
      .pace_grant_i  (pace_grant_i),
      .bulk_valid_o  (bulk_valid),
      .bulk_data_o   (bulk_data),
      .bulk_mark_o   (bulk_mark),
      .bulk_trig_id_o(bulk_trig_id),
      .bulk_ready_i  (bulk_ready_i),
      .bar_due_o     (bar_due),
      .bar_stop_o    (bar_stop),
      .bar_tag_o     (bar_tag),
      .bar_pop_i     (bar_pop_i),
      .bar_free_i    (bar_free_i),
      .stat_o        (),
      .fence_i       (1'b0),
      .clear_i       (1'b0),
      .contain_due_o (),
      .contain_pop_i (1'b0)
  );

  // class order: bulk, barrier, event host, event pe0, event pe1
  logic [Classes-1:0] pulse;
  logic [Classes-1:0] send;
  logic [Classes-1:0] sent_q;
  logic [CountBits-1:0] held_q[Classes];
  logic [CountBits-1:0] stored[Classes];
  logic [CountBits-1:0] owed[Classes];
  logic [CountBits-1:0] total[Classes];

  assign pulse = {
    link_credit.event_pe1,
    link_credit.event_pe0,
    link_credit.event_host,
    link_credit.barrier,
    link_credit.bulk
  };

  always_comb begin
    send[0] = link_valid_i && !link_side_i.ctl;
    for (int unsigned index = 1; index < Classes; index++) begin
      send[index] = link_valid_i && link_side_i.ctl && (link_side_i.cls == 3'(index));
    end
  end

  // credits held by the module, seen from the ports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
      for (int unsigned index = 0; index < Classes; index++) begin
        held_q[index] <= '0;
      end
    end else begin
      sent_q <= send;
      for (int unsigned index = 0; index < Classes; index++) begin
        held_q[index] <= held_q[index] + CountBits'(pulse[index]) - CountBits'(send[index]);
      end
    end
  end

  // entries and owed credits inside the receiver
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
      total[index] = held_q[index] + CountBits'(sent_q[index]) + stored[index] + owed[index];
    end
  end

  function automatic logic [CountBits-1:0] credits(int unsigned index);
    case (index)
      0: return CountBits'(Cfg.bulk_credits);
      1: return CountBits'(Cfg.barrier_credits);
      default: return CountBits'(Cfg.event_credits);
    endcase
  endfunction

`ifdef FORMAL
  // the module sends only on a held credit, the switch side keeps its handshakes
  always_comb begin
    if (!rst_ni) begin
      assume (!link_valid_i);
    end else begin
      for (int unsigned index = 0; index < Classes; index++) begin
        assume (!send[index] || (held_q[index] != '0));
      end
      assume ((pace_grant_i & ~pace_req) == '0);
      assume (!bar_pop_i || bar_due);
      assume (!bar_free_i || (dut.bar_placed_q != '0));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned index = 0; index < Classes; index++) begin
        assert (total[index] == credits(index));
      end
    end
  end
`else
  for (genvar index = 0; index < Classes; index++) begin : gen_sva
    credits_conserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni) total[index] == credits(index));
  end
`endif

endmodule
