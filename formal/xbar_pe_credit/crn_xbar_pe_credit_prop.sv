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
  logic [Lanes-1:0] pulse;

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

  // The engine is a receiver with a bulk and a control lane, and every flit on the link takes an
  // entry of its lane.
  logic [Lanes-1:0] arrive;
  logic [Lanes-1:0][CountBits-1:0] switch_held;

  assign arrive[LaneBulk] = link_valid && !link_side.ctl;
  assign arrive[LaneCtl] = link_valid && link_side.ctl;
  assign switch_held[LaneBulk] = CountBits'(dut.bulk_credit_q);
  assign switch_held[LaneCtl] = CountBits'(dut.ctl_credit_q);

  crn_credit_receiver #(
      .Lanes     (Lanes),
      .CountBits (CountBits),
      .MaxCredits(MaxCredits),
      .Strengthen(Strengthen)
  ) u_engine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .arrive_i     (arrive),
      .pulse_i      (engine_pulse_i),
      .free_i       (engine_free_i),
      .held_i       (switch_held),
      .clear_i      ('0),
      .entries_i    ('0),
      .written_off_i('0),
      .invariant_i  ('1),
      .fence_i      ('0),
      .cleared_i    ('0),
      .pulse_o      (pulse),
      .advertised_o (),
      .entries_o    (),
      .owed_o       ()
  );

endmodule
