module crn_ctl_net_credit_prop #(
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

    input logic [crn_pkg::CrnCfgFull.acq_ports-1:0] module_pulse_i,
    input logic [crn_pkg::CrnCfgFull.acq_ports-1:0] module_free_i
);

  import crn_pkg::*;

  localparam crn_cfg_t Cfg = CrnCfgFull;
  localparam int unsigned Links = Cfg.acq_ports;
  localparam int unsigned MaxCredits = 255;
  localparam int unsigned CountBits = 10;

  // reset in the first cycle only
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  logic [Links-1:0] acq_ctl_valid;
  crn_acq_ctl_t [Links-1:0] acq_ctl;
  logic [Links-1:0] pulse;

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
      .acq_trig_sent_o   (),
      .acq_trig_ts_o     (),
      .bucket_hold_o     (),
      .sw_cfg_i          (sw_cfg_i),
      .fence_i           ('0),
      .clear_i           ('0),
      .quiet_o           (),
      .pe_fence_i        ('0),
      .pe_quiet_o        ()
  );

  // Each module is a receiver with one credited lane. A message word takes an entry, a trigger
  // word does not.
  logic [Links-1:0] arrive;
  logic [Links-1:0][CountBits-1:0] switch_held;

  always_comb begin
    for (int unsigned link = 0; link < Links; link++) begin
      arrive[link] = acq_ctl_valid[link] && !acq_ctl[link].trig;
      switch_held[link] = CountBits'(dut.credit_q[link]);
    end
  end

  crn_credit_receiver #(
      .Lanes     (Links),
      .CountBits (CountBits),
      .MaxCredits(MaxCredits),
      .Strengthen(Strengthen)
  ) u_module (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .arrive_i     (arrive),
      .pulse_i      (module_pulse_i),
      .free_i       (module_free_i),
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
