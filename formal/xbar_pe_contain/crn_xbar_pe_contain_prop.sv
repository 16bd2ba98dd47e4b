module crn_xbar_pe_contain_prop #(
    parameter bit Strengthen = 1'b1
) (
    input logic clk_i,

    input crn_pkg::crn_circ_ctx_t [crn_pkg::CrnCfgFull.port_max_circuits-1:0] ctx_i,
    input logic                                                               cal_valid_i,
    input logic                                                               cal_ctx_i,

    input logic [crn_pkg::CrnCfgFull.acq_ports-1:0]                        pkt_ready_i,
    input logic [crn_pkg::CrnCfgFull.acq_ports-1:0]                        pkt_port_i,
    input logic [crn_pkg::CrnCfgFull.acq_ports-1:0][                  4:0] pkt_len_i,
    input logic [crn_pkg::CrnCfgFull.acq_ports-1:0][                  8:0] backlog_i,
    input logic [crn_pkg::CrnCfgFull.acq_ports-1:0]                        beat_valid_i,
    input logic [crn_pkg::CrnCfgFull.acq_ports-1:0][crn_pkg::DataBits-1:0] beat_data_i,
    input logic [crn_pkg::CrnCfgFull.acq_ports-1:0]                        abort_i,

    input logic [crn_pkg::CrnCfgFull.acq_ports-1:0] gap_valid_i,
    input logic [crn_pkg::CrnCfgFull.acq_ports-1:0][crn_pkg::PayloadBits-1:0] gap_seq_i,
    input logic msg_valid_i,
    input crn_pkg::crn_ctl_msg_t msg_i,

    input logic [1:0]      engine_pulse_i,
    input logic [1:0]      engine_free_i,
    input logic [1:0][4:0] engine_entries_i,

    input logic fence_rise_i,
    input logic clear_start_i,
    input logic clear_end_i
);

  import crn_pkg::*;

  localparam crn_cfg_t Cfg = CrnCfgFull;
  localparam int unsigned Streams = Cfg.acq_ports;
  localparam int unsigned Lanes = 2;
  localparam int unsigned LaneBulk = 0;
  localparam int unsigned LaneCtl = 1;
  localparam int unsigned MaxCredits = 16;
  localparam int unsigned CountBits = 8;

  // reset in the first cycle only
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // Containment in the order of the specification: the fence rises in any cycle, the clear
  // starts in any later cycle of the fence and lasts one cycle or more, and the fence falls
  // with the clear. A fence may rise again in any cycle of the bring-up.
  logic fence;
  logic clear;
  logic fence_q;
  logic clear_q;

  assign fence = fence_q || fence_rise_i;
  assign clear = clear_q || (fence_q && clear_start_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q <= 1'b0;
      clear_q <= 1'b0;
    end else begin
      fence_q <= fence && !(clear && clear_end_i);
      clear_q <= clear && !clear_end_i;
    end
  end

  logic link_valid;
  crn_pe_side_t link_side;
  crn_pe_credit_t link_credit;
  logic [Lanes-1:0] pulse;
  logic [Lanes-1:0] free;

  assign link_credit.bulk = pulse[LaneBulk];
  assign link_credit.ctl  = pulse[LaneCtl];

  crn_xbar_pe #(
      .Cfg (Cfg),
      .Port(0)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctx_i        (ctx_i),
      .cal_valid_i  (cal_valid_i),
      .cal_ctx_i    (cal_ctx_i),
      .pkt_ready_i  (pkt_ready_i),
      .pkt_port_i   (pkt_port_i),
      .pkt_len_i    (pkt_len_i),
      .backlog_i    (backlog_i),
      .pkt_grant_o  (),
      .beat_valid_i (beat_valid_i),
      .beat_data_i  (beat_data_i),
      .beat_pop_o   (),
      .abort_i      (abort_i),
      .gap_valid_i  (gap_valid_i),
      .gap_seq_i    (gap_seq_i),
      .gap_ready_o  (),
      .msg_valid_i  (msg_valid_i),
      .msg_i        (msg_i),
      .msg_ready_o  (),
      .link_valid_o (link_valid),
      .link_data_o  (),
      .link_side_o  (link_side),
      .link_credit_i(link_credit),
      .fence_i      (fence),
      .clear_i      (clear),
      .quiet_o      ()
  );

  // The engine's receive entries per lane are held in a register without reset, free at start
  // and chosen again from engine_entries_i by each clear, up to the 16 of the specification.
  // The engine is in reset while the clear lasts. Otherwise it returns a credit that it owes and
  // frees a held entry in any cycle, fence or not.
  logic [CountBits-1:0] advertised[Lanes];
  logic [CountBits-1:0] entries_next[Lanes];
  logic [Lanes-1:0] arrive;
  logic [Lanes-1:0] dropped;
  logic [CountBits-1:0] switch_held[Lanes];
  logic [CountBits-1:0] entries_q[Lanes];
  logic [CountBits-1:0] owed_q[Lanes];
  logic [CountBits-1:0] lost_q[Lanes];
  logic [CountBits-1:0] total[Lanes];

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      entries_next[lane] = (engine_entries_i[lane] > 5'(MaxCredits)) ? CountBits'(MaxCredits) :
          CountBits'(engine_entries_i[lane]);
      pulse[lane] = engine_pulse_i[lane] && (owed_q[lane] != '0) && !clear;
      free[lane] = engine_free_i[lane] && (entries_q[lane] != '0) && !clear;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (rst_ni && clear) begin
        advertised[lane] <= entries_next[lane];
      end
    end
  end

  // a flit decided in the cycle before the fence rose is dropped at the link
  assign arrive[LaneBulk] = link_valid && !link_side.ctl;
  assign arrive[LaneCtl] = link_valid && link_side.ctl;
  assign dropped[LaneBulk] = dut.valid_q && fence && !dut.side_q.ctl;
  assign dropped[LaneCtl] = dut.valid_q && fence && dut.side_q.ctl;
  assign switch_held[LaneBulk] = CountBits'(dut.bulk_credit_q);
  assign switch_held[LaneCtl] = CountBits'(dut.ctl_credit_q);

  // The credits written off by the fence are those of the pulses that it ignores and of the
  // dropped flits. The reset advertisement is the initial owed count.
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (!rst_ni) begin
        entries_q[lane] <= '0;
        owed_q[lane] <= advertised[lane];
        lost_q[lane] <= '0;
      end else if (clear) begin
        entries_q[lane] <= '0;
        owed_q[lane] <= entries_next[lane];
        lost_q[lane] <= '0;
      end else begin
        entries_q[lane] <= entries_q[lane] + CountBits'(arrive[lane]) - CountBits'(free[lane]);
        owed_q[lane] <= owed_q[lane] - CountBits'(pulse[lane]) + CountBits'(free[lane]);
        lost_q[lane] <= lost_q[lane] + CountBits'(pulse[lane] && fence) + CountBits'(dropped[lane]);
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      total[lane] = switch_held[lane] + CountBits'(arrive[lane]) + CountBits'(dropped[lane]) +
          entries_q[lane] + owed_q[lane] + lost_q[lane];
    end
  end

  // the switch's credits of the cycle before, to see what a fenced cycle counted
  logic fenced_q;
  logic cleared_q;
  logic [CountBits-1:0] held_before_q[Lanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fenced_q  <= 1'b0;
      cleared_q <= 1'b0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        held_before_q[lane] <= '0;
      end
    end else begin
      fenced_q  <= fence;
      cleared_q <= clear;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        held_before_q[lane] <= switch_held[lane];
      end
    end
  end

  // every count within the advertisement, and a loss only under the fence, make the sums
  // inductive
  logic [Lanes-1:0] bounded;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      bounded[lane] = (advertised[lane] <= CountBits'(MaxCredits)) &&
          (switch_held[lane] <= advertised[lane]) && (entries_q[lane] <= advertised[lane]) &&
          (owed_q[lane] <= advertised[lane]) && (lost_q[lane] <= advertised[lane]) &&
          ((lost_q[lane] == '0) || fence_q) && (fenced_q == (fence_q || cleared_q)) &&
          (!clear_q || (cleared_q && fence_q)) &&
          (held_before_q[lane] <= CountBits'(MaxCredits));
    end
  end

`ifdef FORMAL
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      assume (advertised[lane] <= CountBits'(MaxCredits));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        // outside the fence the switch holds every credit that the engine does not hold, owe
        // or have on the link
        assert (fence || arrive[lane] || (entries_q[lane] != '0) || (owed_q[lane] != '0) ||
                (switch_held[lane] == advertised[lane]));
        // a pulse that meets the fence is not counted, and the clear leaves no credit
        assert (!fenced_q || cleared_q || (switch_held[lane] <= held_before_q[lane]));
        assert (!cleared_q || (switch_held[lane] == '0));
        // every flit finds an entry whose credit the engine returned, and no credit is lost or
        // counted twice
        assert (!arrive[lane] || (entries_q[lane] + owed_q[lane] + lost_q[lane] <
                                  advertised[lane]));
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
  // the model takes its reset at the first edge, so the checks start one edge later
  logic checked_q = 1'b0;

  always_ff @(posedge clk_i) begin
    checked_q <= rst_ni;
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_sva
    full_count_after_bring_up :
    assert property (@(posedge clk_i) disable iff (!checked_q)
        !fence && !arrive[lane] && entries_q[lane] == '0 && owed_q[lane] == '0 |->
        switch_held[lane] == advertised[lane]);
    fenced_pulse_not_counted :
    assert property (@(posedge clk_i) disable iff (!checked_q)
        fenced_q && !cleared_q |-> switch_held[lane] <= held_before_q[lane]);
    cleared_to_zero :
    assert property (@(posedge clk_i) disable iff (!checked_q)
        cleared_q |-> switch_held[lane] == '0);
    flit_has_entry :
    assert property (@(posedge clk_i) disable iff (!checked_q)
        arrive[lane] |-> entries_q[lane] + owed_q[lane] + lost_q[lane] < advertised[lane]);
    credits_conserved :
    assert property (@(posedge clk_i) disable iff (!checked_q) total[lane] == advertised[lane]);
    counts_bounded :
    assert property (@(posedge clk_i) disable iff (!checked_q) bounded[lane]);
  end
`endif

endmodule
