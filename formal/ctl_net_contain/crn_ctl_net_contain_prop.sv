module crn_ctl_net_contain_prop #(
    parameter bit Strengthen = 1'b1
) (
    input logic clk_i,

    input logic                  [crn_pkg::CrnCfgFull.acq_ports-1:0]      resp_valid_i,
    input crn_pkg::crn_ctl_msg_t [crn_pkg::CrnCfgFull.acq_ports-1:0]      resp_msg_i,
    input logic                  [crn_pkg::CrnCfgFull.acq_ports-1:0][2:0] event_valid_i,
    input crn_pkg::crn_ctl_msg_t [crn_pkg::CrnCfgFull.acq_ports-1:0][2:0] event_msg_i,
    input logic                  [crn_pkg::CrnCfgFull.acq_ports-1:0][3:0] pace_req_i,

    input logic                  host_req_valid_i,
    input crn_pkg::crn_ctl_msg_t host_req_msg_i,
    input logic                  order_valid_i,
    input crn_pkg::crn_ctl_msg_t order_msg_i,
    input logic                  contain_valid_i,
    input crn_pkg::crn_ctl_msg_t contain_msg_i,

    input logic [1:0] pe_ctl_ready_i,
    input logic       host_event_ready_i,

    input logic                                        trig_valid_i,
    input logic                 [crn_pkg::MsgBits-1:0] trig_event_i,
    input crn_pkg::crn_sw_cfg_t                        sw_cfg_i,

    input logic [crn_pkg::CrnCfgFull.acq_ports-1:0]      module_pulse_i,
    input logic [crn_pkg::CrnCfgFull.acq_ports-1:0]      module_free_i,
    input logic [crn_pkg::CrnCfgFull.acq_ports-1:0][7:0] module_entries_i,

    input logic [crn_pkg::CrnCfgFull.acq_ports-1:0] fence_rise_i,
    input logic [crn_pkg::CrnCfgFull.acq_ports-1:0] clear_start_i,
    input logic [crn_pkg::CrnCfgFull.acq_ports-1:0] clear_end_i,
    input logic [                              1:0] pe_fence_i
);

  import crn_pkg::*;

  localparam crn_cfg_t Cfg = CrnCfgFull;
  localparam int unsigned Links = Cfg.acq_ports;
  localparam int unsigned CountBits = 10;

  // reset in the first cycle only
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // Containment of each acquisition port in the order of the specification: the fence rises in
  // any cycle, the clear starts in any later cycle of the fence and lasts one cycle or more, and
  // the fence falls with the clear. A fence may rise again in any cycle of the bring-up. The
  // engines' fences are free.
  logic [Links-1:0] fence;
  logic [Links-1:0] clear;
  logic [Links-1:0] fence_q;
  logic [Links-1:0] clear_q;

  assign fence = fence_q | fence_rise_i;
  assign clear = clear_q | (fence_q & clear_start_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q <= '0;
      clear_q <= '0;
    end else begin
      fence_q <= fence & ~(clear & clear_end_i);
      clear_q <= clear & ~clear_end_i;
    end
  end

  logic [Links-1:0] acq_ctl_valid;
  crn_acq_ctl_t [Links-1:0] acq_ctl;
  logic [Links-1:0] pulse;
  logic [Links-1:0] free;

  crn_ctl_net #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .resp_valid_i      (resp_valid_i),
      .resp_msg_i        (resp_msg_i),
      .resp_ready_o      (),
      .event_valid_i     (event_valid_i),
      .event_msg_i       (event_msg_i),
      .event_ready_o     (),
      .pace_req_i        (pace_req_i),
      .pace_grant_o      (),
      .host_req_valid_i  (host_req_valid_i),
      .host_req_msg_i    (host_req_msg_i),
      .host_req_ready_o  (),
      .order_valid_i     (order_valid_i),
      .order_msg_i       (order_msg_i),
      .order_ready_o     (),
      .order_room_o      (),
      .contain_valid_i   (contain_valid_i),
      .contain_msg_i     (contain_msg_i),
      .contain_ready_o   (),
      .acq_ctl_valid_o   (acq_ctl_valid),
      .acq_ctl_o         (acq_ctl),
      .acq_ctl_credit_i  (pulse),
      .pe_ctl_valid_o    (),
      .pe_ctl_msg_o      (),
      .pe_ctl_ready_i    (pe_ctl_ready_i),
      .host_rsp_valid_o  (),
      .host_rsp_msg_o    (),
      .host_event_valid_o(),
      .host_event_msg_o  (),
      .host_event_ready_i(host_event_ready_i),
      .trig_valid_i      (trig_valid_i),
      .trig_event_i      (trig_event_i),
      .acq_trig_valid_o  (),
      .acq_trig_ts_o     (),
      .bucket_hold_o     (),
      .sw_cfg_i          (sw_cfg_i),
      .fence_i           (fence),
      .clear_i           (clear),
      .quiet_o           (),
      .pe_fence_i        (pe_fence_i),
      .pe_quiet_o        ()
  );

  // The receive entries of each module are held in a register without reset, free at start and
  // chosen again from module_entries_i by each clear, up to the 255 that the switch's count
  // holds. The module is in reset while its clear lasts. Otherwise it returns a credit that it
  // owes and frees a held entry in any cycle, fence or not. Trigger words take no entry.
  logic [CountBits-1:0] advertised[Links];
  logic [Links-1:0] arrive;
  logic [CountBits-1:0] switch_held[Links];
  logic [CountBits-1:0] entries_q[Links];
  logic [CountBits-1:0] owed_q[Links];
  logic [CountBits-1:0] total[Links];

  always_comb begin
    for (int unsigned link = 0; link < Links; link++) begin
      pulse[link] = module_pulse_i[link] && (owed_q[link] != '0) && !clear[link];
      free[link] = module_free_i[link] && (entries_q[link] != '0) && !clear[link];
      arrive[link] = acq_ctl_valid[link] && !acq_ctl[link].trig;
      switch_held[link] = CountBits'(dut.credit_q[link]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned link = 0; link < Links; link++) begin
      if (rst_ni && clear[link]) begin
        advertised[link] <= CountBits'(module_entries_i[link]);
      end
    end
  end

  // the reset advertisement is the initial owed count
  always_ff @(posedge clk_i) begin
    for (int unsigned link = 0; link < Links; link++) begin
      if (!rst_ni) begin
        entries_q[link] <= '0;
        owed_q[link] <= advertised[link];
      end else if (clear[link]) begin
        entries_q[link] <= '0;
        owed_q[link] <= CountBits'(module_entries_i[link]);
      end else begin
        entries_q[link] <= entries_q[link] + CountBits'(arrive[link]) - CountBits'(free[link]);
        owed_q[link] <= owed_q[link] - CountBits'(pulse[link]) + CountBits'(free[link]);
      end
    end
  end

  // switch credits, the word on the link, module entries and credits not yet returned
  always_comb begin
    for (int unsigned link = 0; link < Links; link++) begin
      total[link] = switch_held[link] + CountBits'(arrive[link]) + entries_q[link] + owed_q[link];
    end
  end

  logic [Links-1:0] cleared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_q <= '0;
    end else begin
      cleared_q <= clear;
    end
  end

  // every count within the advertisement makes the sum inductive
  logic [Links-1:0] bounded;

  always_comb begin
    for (int unsigned link = 0; link < Links; link++) begin
      bounded[link] = (switch_held[link] <= advertised[link]) &&
          (entries_q[link] <= advertised[link]) && (owed_q[link] <= advertised[link]) &&
          (!clear_q[link] || (cleared_q[link] && fence_q[link]));
    end
  end

`ifdef FORMAL
  always_comb begin
    for (int unsigned link = 0; link < Links; link++) begin
      assume (advertised[link] <= CountBits'(8'hff));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned link = 0; link < Links; link++) begin
        // outside the fence the switch holds every credit that the module does not hold, owe
        // or have on the link
        assert (fence[link] || arrive[link] || (entries_q[link] != '0) ||
                (owed_q[link] != '0) || (switch_held[link] == advertised[link]));
        // the credits of words taken before the fence, counted while fenced, end with the clear
        assert (!cleared_q[link] || (switch_held[link] == '0));
        // every message word finds an entry whose credit the module returned, and no credit is
        // lost or counted twice
        assert (!arrive[link] || (entries_q[link] + owed_q[link] < advertised[link]));
        assert (total[link] == advertised[link]);
      end
    end
  end

  // the invariant, which a bounded run leaves out to check the property alone
  always_ff @(posedge clk_i) begin
    if (rst_ni && Strengthen) begin
      for (int unsigned link = 0; link < Links; link++) begin
        assert (bounded[link]);
      end
    end
  end
`else
  // the model takes its reset at the first edge, so the checks start one edge later
  logic checked_q = 1'b0;

  always_ff @(posedge clk_i) begin
    checked_q <= rst_ni;
  end

  for (genvar link = 0; link < Links; link++) begin : gen_sva
    full_count_after_bring_up :
    assert property (@(posedge clk_i) disable iff (!checked_q)
        !fence[link] && !arrive[link] && entries_q[link] == '0 && owed_q[link] == '0 |->
        switch_held[link] == advertised[link]);
    cleared_to_zero :
    assert property (@(posedge clk_i) disable iff (!checked_q)
        cleared_q[link] |-> switch_held[link] == '0);
    word_has_entry :
    assert property (@(posedge clk_i) disable iff (!checked_q)
        arrive[link] |-> entries_q[link] + owed_q[link] < advertised[link]);
    credits_conserved :
    assert property (@(posedge clk_i) disable iff (!checked_q) total[link] == advertised[link]);
    counts_bounded :
    assert property (@(posedge clk_i) disable iff (!checked_q) bounded[link]);
  end
`endif

endmodule
