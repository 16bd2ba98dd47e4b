module crn_tb_pe #(
    parameter int unsigned Port = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic port_rst_ni,
    input logic valid_i,
    input logic [511:0] data_i,
    input crn_pkg::crn_pe_side_t side_i,
    output crn_pkg::crn_pe_credit_t credit_o
);
  import crn_pkg::*;
  import crn_tb_pkg::*;

  // control flit position inside a packet, and the ends of packets
  int position;
  int kind;
  int packet_end;
  bit short_split;

  covergroup cg_pe_link;
    cp_position: coverpoint position {
      bins between_packets = {-1};
      bins after_beat[] = {[1 : 15]};
    }
    cp_kind: coverpoint kind {bins event_msg = {0}; bins gap_event = {1};}
    cx_position_kind: cross cp_position, cp_kind;
  endgroup

  covergroup cg_pe_packet;
    cp_end: coverpoint packet_end {bins full = {0}; bins short_after_stop = {1}; bins aborted = {2};}
    cp_short_split: coverpoint short_split {bins hit = {1};}
  endgroup

  // gap events after an aborted packet of their stream, or covering beats never sent
  bit after_abort;
  bit [(1<<StreamBits)-1:0] aborted;

  covergroup cg_pe_gap;
    cp_after_abort: coverpoint after_abort {bins after_abort = {1}; bins unsent = {0};}
  endgroup

  cg_pe_link link_cg = new();
  cg_pe_packet packet_cg = new();
  cg_pe_gap gap_cg = new();

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pe_h[Port].reset();
      credit_o <= '0;
      aborted = '0;
    end else if (!port_rst_ni) begin
      // the engine's own reset drops its link state, and it advertises its credits again after it
      pe_h[Port].reset();
      credit_o <= '0;
    end else begin
      crn_pe_credit_t credit;
      if (valid_i && side_i.ctl) begin
        crn_ctl_msg_t m;
        m = data_i[63:0];
        position = pe_h[Port].in_pkt ? pe_h[Port].pkt_beats : -1;
        kind = m.opcode == OpGapEvent;
        link_cg.sample();
        if (m.opcode == OpGapEvent) begin
          after_abort = aborted[m.src[StreamBits-1:0]];
          aborted[m.src[StreamBits-1:0]] = 1'b0;
          gap_cg.sample();
        end
      end
      if (valid_i && !side_i.ctl && side_i.last) begin
        packet_end = side_i.abort ? 2 : (pe_h[Port].pkt_beats + 1 < 16 ? 1 : 0);
        short_split = !side_i.abort && pe_h[Port].pkt_beats + 1 < 16 && pe_h[Port].pkt_preempted;
        packet_cg.sample();
        aborted[side_i.stream] = side_i.abort;
      end
      pe_h[Port].step(valid_i, data_i, side_i, credit);
      credit_o <= credit;
    end
  end

endmodule
