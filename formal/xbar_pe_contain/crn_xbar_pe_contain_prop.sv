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

  logic fence;
  logic clear;
  logic fence_q;
  logic clear_q;
  logic fenced_q;
  logic cleared_q;

  crn_containment_driver u_containment (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fence_rise_i (fence_rise_i),
      .clear_start_i(clear_start_i),
      .clear_end_i  (clear_end_i),
      .fence_o      (fence),
      .clear_o      (clear),
      .fence_q_o    (fence_q),
      .clear_q_o    (clear_q),
      .fenced_q_o   (fenced_q),
      .cleared_q_o  (cleared_q)
  );

  logic link_valid;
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

  // The engine is a receiver with a bulk and a control lane, which takes a new number of
  // entries at each clear, up to the 16 of the specification. Every flit on the link takes an
  // entry of its lane, and a flit decided in the cycle before the fence rose is dropped at the
  // link.
  logic [Lanes-1:0] arrive;
  logic [Lanes-1:0] dropped;
  logic [Lanes-1:0][CountBits-1:0] switch_held;
  logic [Lanes-1:0][CountBits-1:0] entries_next;
  logic [Lanes-1:0][CountBits-1:0] written_off;
  logic [Lanes-1:0] own_invariant;
  logic [Lanes-1:0][CountBits-1:0] advertised;
  logic [Lanes-1:0][CountBits-1:0] entries;
  logic [Lanes-1:0][CountBits-1:0] owed;
  logic [CountBits-1:0] lost_q[Lanes];
  logic [CountBits-1:0] held_before_q[Lanes];

  assign arrive[LaneBulk] = link_valid && !link_side.ctl;
  assign arrive[LaneCtl] = link_valid && link_side.ctl;
  assign dropped[LaneBulk] = dut.valid_q && fence && !dut.side_q.ctl;
  assign dropped[LaneCtl] = dut.valid_q && fence && dut.side_q.ctl;
  assign switch_held[LaneBulk] = CountBits'(dut.bulk_credit_q);
  assign switch_held[LaneCtl] = CountBits'(dut.ctl_credit_q);

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      entries_next[lane] = (engine_entries_i[lane] > 5'(MaxCredits)) ? CountBits'(MaxCredits) :
          CountBits'(engine_entries_i[lane]);
      written_off[lane] = CountBits'(dropped[lane]) + lost_q[lane];
    end
  end

  // The credits written off by the fence are those of the pulses that it ignores and of the
  // dropped flits.
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (!rst_ni || clear) begin
        lost_q[lane] <= '0;
      end else begin
        lost_q[lane] <= lost_q[lane] + CountBits'(pulse[lane] && fence) + CountBits'(dropped[lane]);
      end
    end
  end

  // the switch's credits of the cycle before, to see what a fenced cycle counted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        held_before_q[lane] <= '0;
      end
    end else begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        held_before_q[lane] <= switch_held[lane];
      end
    end
  end

  // a loss only under the fence, and the harness's registers tied to the sequence
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      own_invariant[lane] = (advertised[lane] <= CountBits'(MaxCredits)) &&
          (lost_q[lane] <= advertised[lane]) && ((lost_q[lane] == '0) || fence_q) &&
          (fenced_q == (fence_q || cleared_q)) && (!clear_q || (cleared_q && fence_q)) &&
          (held_before_q[lane] <= CountBits'(MaxCredits));
    end
  end

  crn_credit_receiver #(
      .Lanes     (Lanes),
      .CountBits (CountBits),
      .MaxCredits(MaxCredits),
      .Strengthen(Strengthen),
      .Contained (1'b1)
  ) u_engine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .arrive_i     (arrive),
      .pulse_i      (engine_pulse_i),
      .free_i       (engine_free_i),
      .held_i       (switch_held),
      .clear_i      ({Lanes{clear}}),
      .entries_i    (entries_next),
      .written_off_i(written_off),
      .invariant_i  (own_invariant),
      .fence_i      ({Lanes{fence}}),
      .cleared_i    ({Lanes{cleared_q}}),
      .pulse_o      (pulse),
      .advertised_o (advertised),
      .entries_o    (entries),
      .owed_o       (owed)
  );

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        // a pulse that meets the fence is not counted
        assert (!fenced_q || cleared_q || (switch_held[lane] <= held_before_q[lane]));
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
    fenced_pulse_not_counted :
    assert property (@(posedge clk_i) disable iff (!checked_q)
        fenced_q && !cleared_q |-> switch_held[lane] <= held_before_q[lane]);
  end
`endif

endmodule
