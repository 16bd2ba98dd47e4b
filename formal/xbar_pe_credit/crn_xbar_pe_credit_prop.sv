module crn_xbar_pe_credit_prop #(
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

    input logic [1:0] engine_pulse_i,
    input logic [1:0] engine_free_i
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

  logic [Streams-1:0] pkt_grant;
  logic [Streams-1:0] beat_pop;
  logic [Streams-1:0] gap_ready;
  logic msg_ready;
  logic link_valid;
  logic [DataBits-1:0] link_data;
  crn_pe_side_t link_side;
  crn_pe_credit_t link_credit;

  assign link_credit.bulk = engine_pulse_i[LaneBulk];
  assign link_credit.ctl  = engine_pulse_i[LaneCtl];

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
      .pkt_grant_o  (pkt_grant),
      .beat_valid_i (beat_valid_i),
      .beat_data_i  (beat_data_i),
      .beat_pop_o   (beat_pop),
      .abort_i      (abort_i),
      .gap_valid_i  (gap_valid_i),
      .gap_seq_i    (gap_seq_i),
      .gap_ready_o  (gap_ready),
      .msg_valid_i  (msg_valid_i),
      .msg_i        (msg_i),
      .msg_ready_o  (msg_ready),
      .link_valid_o (link_valid),
      .link_data_o  (link_data),
      .link_side_o  (link_side),
      .link_credit_i(link_credit),
      .fence_i      (1'b0),
      .clear_i      (1'b0),
      .quiet_o      ()
  );

  // The engine's receive entries per lane are the free initial values of two registers that
  // never change. The engine advertises each entry once after reset and again each time it
  // frees it, and frees entries at will.
  logic [CountBits-1:0] advertised[Lanes];
  logic [Lanes-1:0] arrive;
  logic [CountBits-1:0] switch_held[Lanes];
  logic [CountBits-1:0] entries_q[Lanes];
  logic [CountBits-1:0] owed_q[Lanes];
  logic [CountBits-1:0] total[Lanes];

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      advertised[lane] <= advertised[lane];
    end
  end

  assign arrive[LaneBulk] = link_valid && !link_side.ctl;
  assign arrive[LaneCtl] = link_valid && link_side.ctl;
  assign switch_held[LaneBulk] = CountBits'(dut.bulk_credit_q);
  assign switch_held[LaneCtl] = CountBits'(dut.ctl_credit_q);

  // the reset advertisement is the initial owed count
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (!rst_ni) begin
        entries_q[lane] <= '0;
        owed_q[lane] <= advertised[lane];
      end else begin
        entries_q[lane] <= entries_q[lane] + CountBits'(arrive[lane]) -
            CountBits'(engine_free_i[lane]);
        owed_q[lane] <= owed_q[lane] - CountBits'(engine_pulse_i[lane]) +
            CountBits'(engine_free_i[lane]);
      end
    end
  end

  // switch credits, the flit on the link, engine entries and credits not yet returned
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      total[lane] = switch_held[lane] + CountBits'(arrive[lane]) + entries_q[lane] + owed_q[lane];
    end
  end

  // every count within the advertisement makes the sum inductive
  logic [Lanes-1:0] bounded;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      bounded[lane] = (switch_held[lane] <= advertised[lane]) &&
          (entries_q[lane] <= advertised[lane]) && (owed_q[lane] <= advertised[lane]);
    end
  end

`ifdef FORMAL
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      assume (advertised[lane] <= CountBits'(MaxCredits));
      if (rst_ni) begin
        assume (!engine_pulse_i[lane] || (owed_q[lane] != '0));
        assume (!engine_free_i[lane] || (entries_q[lane] != '0));
      end
    end
  end

  // every flit finds an entry whose credit the engine returned, and no credit is lost or
  // counted twice
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        assert (!arrive[lane] || (entries_q[lane] + owed_q[lane] < advertised[lane]));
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
    flit_has_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        arrive[lane] |-> entries_q[lane] + owed_q[lane] < advertised[lane]);
    credits_conserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni) total[lane] == advertised[lane]);
    counts_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bounded[lane]);
  end
`endif

endmodule
