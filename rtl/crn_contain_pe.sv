module crn_contain_pe #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    parameter int unsigned Port = 8,
    localparam int unsigned Lanes = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input crn_pkg::crn_pe_credit_t credit_i,
    input logic                    valid_i,
    input crn_pkg::crn_pe_side_t   side_i,

    output logic              [Lanes-1:0] err_valid_o,
    output crn_pkg::crn_err_t [Lanes-1:0] err_o,

    input logic clear_i
);

  import crn_pkg::*;

  // An engine may advertise at most this many credits per lane. Its receive queues are its own,
  // so the switch has no other figure to hold the returned credits against.
  localparam int unsigned PeCredits = 16;
  localparam int unsigned HeldBits = $clog2(PeCredits + 1);
  localparam logic [HeldBits-1:0] HeldMax = HeldBits'(PeCredits);

  // detail codes: the bulk lane shares code 0 with the acquisition bulk lane
  localparam logic [ErrInfoBits-1:0] DetailBulk = ErrInfoBits'(0);
  localparam logic [ErrInfoBits-1:0] DetailCtl = ErrInfoBits'(6);

  // input register, index 0 bulk and 1 control
  logic [Lanes-1:0] returned_q;
  logic [Lanes-1:0] sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_q <= '0;
      sent_q     <= '0;
    end else if (clear_i) begin
      returned_q <= '0;
      sent_q     <= '0;
    end else begin
      returned_q <= {credit_i.ctl, credit_i.bulk};
      sent_q     <= {valid_i && side_i.ctl, valid_i && !side_i.ctl};
    end
  end

  // credits the switch holds
  logic [HeldBits-1:0] held_q[Lanes];
  logic [Lanes-1:0] overflow;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      overflow[lane] = returned_q[lane] && !sent_q[lane] && (held_q[lane] == HeldMax);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        held_q[lane] <= '0;
      end
    end else if (clear_i) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        held_q[lane] <= '0;
      end
    end else begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (returned_q[lane] && !sent_q[lane] && !overflow[lane]) begin
          held_q[lane] <= held_q[lane] + 1'b1;
        end else if (!returned_q[lane] && sent_q[lane] && (held_q[lane] != '0)) begin
          held_q[lane] <= held_q[lane] - 1'b1;
        end
      end
    end
  end

  // report
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      err_valid_o[lane] = overflow[lane];
      err_o[lane] = '{
          cause: ErrCreditOverflow,
          port: PortIdBits'(PortPe0 + Port),
          info: (lane == 0) ? DetailBulk : DetailCtl
      };
    end
  end

  logic unused_side;
  assign unused_side = ^{side_i.first, side_i.last, side_i.abort, side_i.stream, Cfg.pe_ports};

`ifndef SYNTHESIS
  // the switch sends a flit only on a credit it holds
  bulk_sent_on_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sent_q[0] |-> held_q[0] != '0 || returned_q[0]);
  ctl_sent_on_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sent_q[1] |-> held_q[1] != '0 || returned_q[1]);

  held_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q[0] <= HeldMax && held_q[1] <= HeldMax);
`endif

endmodule
