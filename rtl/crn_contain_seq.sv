module crn_contain_seq #(
    localparam int unsigned NumPorts = crn_pkg::ContainPorts,
    localparam int unsigned NumResets = crn_pkg::ContainResets,
    localparam int unsigned LengthBits = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumPorts-1:0] break_i,
    input logic [NumPorts-1:0] enable_i,
    input logic [NumPorts-1:0] quiet_i,
    input logic [LengthBits-1:0] length_i,

    output logic [NumPorts-1:0] fence_o,
    output logic [NumPorts-1:0] clear_o,
    output logic [NumResets-1:0] rst_no,

    output logic                  msg_valid_o,
    output crn_pkg::crn_ctl_msg_t msg_o,
    input  logic                  msg_ready_i,

    output logic [NumPorts-1:0] start_o
);

  import crn_pkg::*;

  localparam int unsigned PortBits = $clog2(NumPorts);
  localparam int unsigned PortSpace = 1 << PortBits;
  localparam logic [PortBits-1:0] LastPort = PortBits'(NumPorts - 1);
  localparam logic [LengthBits-1:0] QuietLimit = LengthBits'(ContainQuietCycles);

  typedef enum logic [1:0] {
    SeqIdle  = 2'd0,
    SeqQuiet = 2'd1,
    SeqClear = 2'd2,
    SeqUp    = 2'd3
  } seq_state_e;

  seq_state_e state_q;
  seq_state_e state_d;
  logic [PortBits-1:0] port_q;
  logic [PortBits-1:0] port_d;
  logic [PortBits-1:0] last_q;
  logic [PortBits-1:0] last_d;
  logic [LengthBits-1:0] count_q;
  logic [LengthBits-1:0] count_d;
  logic [NumPorts-1:0] wait_q;
  logic [NumPorts-1:0] wait_d;
  logic [NumPorts-1:0] held_q;
  logic [NumPorts-1:0] held_d;
  logic [NumResets-1:0] rst_q;
  logic [NumPorts-1:0] fence_q;

  // reset output r belongs to port r below the host and to port r + 1 above it
  function automatic int unsigned reset_port(int unsigned r);
    reset_port = (r < int'(PortHost)) ? r : r + 1;
  endfunction

  // ports in the sequence
  logic [NumPorts-1:0] serving;
  logic [NumPorts-1:0] in_clear;
  logic [NumPorts-1:0] start;
  logic [NumPorts-1:0] resume;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      serving[p]  = (state_q inside {SeqQuiet, SeqClear}) && (port_q == PortBits'(p));
      in_clear[p] = (state_q == SeqClear) && (port_q == PortBits'(p));
    end
  end

  assign fence_o = fence_q;
  assign clear_o = held_q | in_clear;
  assign start   = (break_i | ~enable_i) & ~fence_o;
  assign resume  = held_q & enable_i & ~wait_q & ~serving;

  // reads by port number see the unused numbers as zero
  logic [PortSpace-1:0] wait_all;
  logic [PortSpace-1:0] quiet_all;
  logic [PortSpace-1:0] enable_all;

  assign wait_all   = PortSpace'(wait_q);
  assign quiet_all  = PortSpace'(quiet_i);
  assign enable_all = PortSpace'(enable_i);

  // next waiting port after the one served last
  logic pick_valid;
  logic [PortBits-1:0] pick;

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int unsigned step = 1; step <= NumPorts; step++) begin
      int unsigned candidate;
      candidate = int'(last_q) + step;
      if (candidate >= NumPorts) begin
        candidate = candidate - NumPorts;
      end
      if (!pick_valid && wait_all[candidate[PortBits-1:0]]) begin
        pick_valid = 1'b1;
        pick = PortBits'(candidate);
      end
    end
  end

  // reset length, 0 acts as 1
  logic [LengthBits-1:0] length;
  logic quiet_expired;
  logic clear_end;
  logic has_notice;

  assign length = (length_i == '0) ? LengthBits'(1) : length_i;
  assign quiet_expired = (state_q == SeqQuiet) && !quiet_all[port_q] && (count_q == LengthBits'(1));
  assign clear_end = (state_q == SeqClear) && (count_q == LengthBits'(1));
  assign has_notice = (port_q < PortHost);

  // a sequence starts in the cycle its fence rises
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_o <= '0;
    end else begin
      start_o <= start;
    end
  end

  always_comb begin
    state_d = state_q;
    port_d  = port_q;
    last_d  = last_q;
    count_d = count_q;
    wait_d  = wait_q | start | resume;
    held_d  = held_q;

    unique case (state_q)
      SeqIdle: begin
        if (pick_valid) begin
          state_d = SeqQuiet;
          port_d = pick;
          last_d = pick;
          count_d = QuietLimit;
          wait_d[pick] = 1'b0;
        end
      end
      SeqQuiet: begin
        if (quiet_all[port_q]) begin
          state_d = SeqClear;
          count_d = length;
          held_d[port_q] = 1'b0;
        end else if (quiet_expired) begin
          // the port waits again, so a quiet that never comes holds up no other port
          state_d = SeqIdle;
          wait_d[port_q] = 1'b1;
        end else begin
          count_d = count_q - 1'b1;
        end
      end
      SeqClear: begin
        count_d = count_q - 1'b1;
        if (clear_end) begin
          if (enable_all[port_q]) begin
            state_d = SeqUp;
          end else begin
            state_d = SeqIdle;
            held_d[port_q] = 1'b1;
          end
        end
      end
      SeqUp: begin
        if (!has_notice || msg_ready_i) begin
          state_d = SeqIdle;
        end
      end
      default: state_d = SeqIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SeqIdle;
      port_q  <= '0;
      last_q  <= LastPort;
      count_q <= '0;
      wait_q  <= '0;
      held_q  <= '0;
    end else begin
      state_q <= state_d;
      port_q  <= port_d;
      last_q  <= last_d;
      count_q <= count_d;
      wait_q  <= wait_d;
      held_q  <= held_d;
    end
  end

  // Fence and reset outputs leave flops loaded from the next state, because the processing egress
  // gates its link output with the fence in the same cycle. The host has no reset output.
  logic [NumPorts-1:0] serving_d;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      serving_d[p] = (state_d inside {SeqQuiet, SeqClear}) && (port_d == PortBits'(p));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q <= '0;
      rst_q   <= '1;
    end else begin
      fence_q <= wait_d | held_d | serving_d;
      for (int unsigned r = 0; r < NumResets; r++) begin
        rst_q[r] <= !(held_d[reset_port(r)] ||
            ((state_d == SeqClear) && (port_d == PortBits'(reset_port(r)))));
      end
    end
  end

  assign rst_no = rst_q;

  // port up notice from node 12
  always_comb begin
    msg_valid_o = (state_q == SeqUp) && has_notice;
    msg_o = '0;
    msg_o.opcode = OpPortUp;
    msg_o.src = NodeContain;
    msg_o.dst = NodeBits'(port_q);
  end

`ifndef SYNTHESIS
  logic [NumResets-1:0] reset_clear;

  always_comb begin
    for (int unsigned r = 0; r < NumResets; r++) begin
      reset_clear[r] = clear_o[reset_port(r)];
    end
  end

  one_port_in_sequence :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(serving));
  served_port_not_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (serving & wait_q) == '0);
  clear_only_when_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (clear_o & ~fence_o) == '0);
  clear_after_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == SeqQuiet && quiet_i[port_q] |=> clear_o[$past(port_q)]);
  expired_port_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      quiet_expired |=> state_q == SeqIdle && wait_q[$past(port_q)] && fence_o[$past(port_q)]);
  quiet_wait_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == SeqQuiet |-> count_q != '0 && count_q <= QuietLimit);
  reset_falls_in_own_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (~rst_no & ~reset_clear) == '0);
  reset_follows_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_no == ~reset_clear);
  notice_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msg_valid_o && !msg_ready_i |=> msg_valid_o && $stable(msg_o));
  port_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(port_q) < NumPorts);
  held_is_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (held_q & ~clear_o) == '0);

  // a break or a disable fences the port from the next cycle, and the fence falls only with the
  // port's clear and with the port enabled
  for (genvar p = 0; p < NumPorts; p++) begin : gen_fence_sva
    fence_on_break :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (break_i[p] || !enable_i[p]) && !fence_o[p] |=> fence_o[p]);
    fence_rises_on_break :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        $rose(fence_o[p]) |-> $past(break_i[p] || !enable_i[p]));
    fence_falls_with_clear :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        $fell(fence_o[p]) |-> $fell(clear_o[p]) && $past(enable_i[p]));
  end
`endif

endmodule
