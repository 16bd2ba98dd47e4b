module crn_xbar
  import crn_pkg::*;
#(
    parameter crn_cfg_t Cfg = CrnCfgFull,
    localparam int unsigned Ports = Cfg.mem_ports,
    localparam int unsigned Contexts = Cfg.port_max_circuits,
    localparam int unsigned Reqs = Cfg.req_ports,
    localparam int unsigned Pes = Cfg.pe_ports,
    localparam int unsigned Streams = Cfg.acq_ports,
    localparam int unsigned BacklogBits = crn_backlog_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // circuits
    input crn_circ_ctx_t [Ports-1:0][Contexts-1:0]      ctx_i,
    input logic          [Ports-1:0]                    cal_valid_i,
    input logic          [Ports-1:0]                    cal_ctx_i,
    input logic          [Ports-1:0][Contexts-1:0]      circ_ready_i,
    input logic          [Ports-1:0][Contexts-1:0][4:0] circ_len_i,
    input logic          [Ports-1:0][Contexts-1:0][BacklogBits-1:0] circ_backlog_i,

    // grants and requester write data to the memory bridges
    output logic       [Ports-1:0] grant_valid_o,
    output crn_grant_t [Ports-1:0] grant_o,
    input  logic       [Ports-1:0] grant_ready_i,
    output logic       [Ports-1:0] wb_valid_o,
    output crn_w_t     [Ports-1:0] wb_o,
    input  logic       [Ports-1:0] wb_ready_i,

    // requester bursts and write data
    input  logic         [Reqs-1:0]                  voq_valid_i,
    input  logic         [Reqs-1:0][MemPortBits-1:0] voq_port_i,
    input  crn_mem_cmd_t [Reqs-1:0]                  voq_cmd_i,
    output logic         [Reqs-1:0]                  voq_ready_o,
    input  logic         [Reqs-1:0]                  wdat_valid_i,
    input  logic         [Reqs-1:0][MemPortBits-1:0] wdat_port_i,
    input  crn_w_t       [Reqs-1:0]                  wdat_i,
    output logic         [Reqs-1:0]                  wdat_ready_o,

    // requesters held back by their tags or reorder slots
    input logic [Reqs-1:0] held_i,

    // requester containment
    input  logic [Reqs-1:0] req_fence_i,
    input  logic [Reqs-1:0] req_clear_i,
    output logic [Reqs-1:0] req_quiet_o,

    input crn_sw_cfg_t sw_cfg_i,

    // processing links: circuits, readers, control messages and containment
    input  crn_circ_ctx_t  [    Pes-1:0][   Contexts-1:0] pe_ctx_i,
    input  logic           [    Pes-1:0]                  pe_cal_valid_i,
    input  logic           [    Pes-1:0]                  pe_cal_ctx_i,
    input  logic           [Streams-1:0]                  pe_pkt_ready_i,
    input  logic           [Streams-1:0]                  pe_pkt_port_i,
    input  logic           [Streams-1:0][            4:0] pe_pkt_len_i,
    input  logic           [Streams-1:0][BacklogBits-1:0] pe_backlog_i,
    output logic           [Streams-1:0]                  pe_pkt_grant_o,
    input  logic           [Streams-1:0]                  pe_beat_valid_i,
    input  logic           [Streams-1:0][   DataBits-1:0] pe_beat_data_i,
    output logic           [Streams-1:0]                  pe_beat_pop_o,
    input  logic           [Streams-1:0]                  pe_abort_i,
    input  logic           [Streams-1:0][    Pes-1:0]                  pe_gap_valid_i,
    input  logic           [Streams-1:0][    Pes-1:0][PayloadBits-1:0] pe_gap_seq_i,
    output logic           [Streams-1:0][    Pes-1:0]                  pe_gap_ready_o,
    input  logic           [    Pes-1:0]                  pe_msg_valid_i,
    input  crn_ctl_msg_t   [    Pes-1:0]                  pe_msg_i,
    output logic           [    Pes-1:0]                  pe_msg_ready_o,
    output logic           [    Pes-1:0]                  pe_valid_o,
    output logic           [    Pes-1:0][   DataBits-1:0] pe_data_o,
    output crn_pe_side_t   [    Pes-1:0]                  pe_side_o,
    input  crn_pe_credit_t [    Pes-1:0]                  pe_credit_i,
    input  logic           [    Pes-1:0]                  pe_fence_i,
    input  logic           [    Pes-1:0]                  pe_clear_i,
    output logic           [    Pes-1:0]                  pe_quiet_o
);

  localparam int unsigned LenBits = 5;

  logic [Ports-1:0][Reqs-1:0] head_valid;
  crn_mem_cmd_t [Ports-1:0][Reqs-1:0] head_cmd;
  logic [Ports-1:0][Reqs-1:0] pop;

  logic [Ports-1:0][Reqs-1:0] credit;
  logic [Reqs-1:0] positive;
  logic round;
  logic [Reqs-1:0] age;
  logic [Reqs-1:0][Reqs-1:0] ahead;
  logic [Ports-1:0] charge_valid;
  logic [Ports-1:0] charge_credit;
  logic [Ports-1:0][ReqBits-1:0] charge_req;
  logic [Ports-1:0][LenBits-1:0] charge_len;
  logic [Ports-1:0][Reqs-1:0] backlog;
  logic [Ports-1:0] stalled;
  logic [Ports-1:0] free;

  crn_xbar_queue #(
      .Cfg(Cfg)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .voq_valid_i (voq_valid_i),
      .voq_port_i  (voq_port_i),
      .voq_cmd_i   (voq_cmd_i),
      .voq_ready_o (voq_ready_o),
      .wdat_valid_i(wdat_valid_i),
      .wdat_port_i (wdat_port_i),
      .wdat_i      (wdat_i),
      .wdat_ready_o(wdat_ready_o),
      .head_valid_o(head_valid),
      .head_cmd_o  (head_cmd),
      .pop_i       (pop),
      .wb_valid_o  (wb_valid_o),
      .wb_o        (wb_o),
      .wb_ready_i  (wb_ready_i),
      .req_fence_i (req_fence_i),
      .req_clear_i (req_clear_i),
      .req_quiet_o (req_quiet_o),
      .sw_cfg_i    (sw_cfg_i)
  );

  // contexts of one stream, on one memory port or several, share its segment buffer's read port
  logic [Ports-1:0][Contexts-1:0] circ_shared;
  logic [Ports-1:0][Contexts-1:0] circ_shared_q;

  always_comb begin
    circ_shared = '0;
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        for (int unsigned n = 0; n < Ports; n++) begin
          for (int unsigned d = 0; d < Contexts; d++) begin
            if (((n != m) || (d != c)) && ctx_i[n][d].valid &&
                (ctx_i[n][d].stream == ctx_i[m][c].stream)) begin
              circ_shared[m][c] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      circ_shared_q <= '0;
    end else begin
      circ_shared_q <= circ_shared;
    end
  end

  for (genvar m = 0; m < Ports; m++) begin : gen_port
    crn_xbar_sched #(
        .Cfg(Cfg)
    ) u_sched (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .ctx_i          (ctx_i[m]),
        .cal_valid_i    (cal_valid_i[m]),
        .cal_ctx_i      (cal_ctx_i[m]),
        .circ_ready_i   (circ_ready_i[m]),
        .circ_len_i     (circ_len_i[m]),
        .circ_backlog_i (circ_backlog_i[m]),
        .circ_shared_i  (circ_shared_q[m]),
        .head_valid_i   (head_valid[m]),
        .head_cmd_i     (head_cmd[m]),
        .held_i         (held_i),
        .pop_o          (pop[m]),
        .grant_valid_o  (grant_valid_o[m]),
        .grant_o        (grant_o[m]),
        .grant_ready_i  (grant_ready_i[m]),
        .credit_i       (credit[m]),
        .positive_i     (positive),
        .round_i        (round),
        .age_i          (age),
        .ahead_i        (ahead),
        .charge_valid_o (charge_valid[m]),
        .charge_credit_o(charge_credit[m]),
        .charge_req_o   (charge_req[m]),
        .charge_len_o   (charge_len[m]),
        .backlog_o      (backlog[m]),
        .stalled_o      (stalled[m]),
        .free_o         (free[m])
    );
  end

  // processing link schedulers, each stream's packets go to one link at a time
  logic [Pes-1:0][Streams-1:0] pe_grant;
  logic [Pes-1:0][Streams-1:0] pe_pop;
  logic [Pes-1:0][Streams-1:0] pe_gap_ready;
  logic [Pes-1:0][Streams-1:0] pe_gap_valid;
  logic [Pes-1:0][Streams-1:0][PayloadBits-1:0] pe_gap_seq;

  // gap events by engine
  for (genvar q = 0; q < Pes; q++) begin : gen_gap
    for (genvar s = 0; s < Streams; s++) begin : gen_stream
      assign pe_gap_valid[q][s] = pe_gap_valid_i[s][q];
      assign pe_gap_seq[q][s] = pe_gap_seq_i[s][q];
      assign pe_gap_ready_o[s][q] = pe_gap_ready[q][s];
    end
  end

  for (genvar q = 0; q < Pes; q++) begin : gen_pe
    crn_xbar_pe #(
        .Cfg (Cfg),
        .Port(q)
    ) u_pe (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .ctx_i        (pe_ctx_i[q]),
        .cal_valid_i  (pe_cal_valid_i[q]),
        .cal_ctx_i    (pe_cal_ctx_i[q]),
        .pkt_ready_i  (pe_pkt_ready_i),
        .pkt_port_i   (pe_pkt_port_i),
        .pkt_len_i    (pe_pkt_len_i),
        .backlog_i    (pe_backlog_i),
        .pkt_grant_o  (pe_grant[q]),
        .beat_valid_i (pe_beat_valid_i),
        .beat_data_i  (pe_beat_data_i),
        .beat_pop_o   (pe_pop[q]),
        .abort_i      (pe_abort_i),
        .gap_valid_i  (pe_gap_valid[q]),
        .gap_seq_i    (pe_gap_seq[q]),
        .gap_ready_o  (pe_gap_ready[q]),
        .msg_valid_i  (pe_msg_valid_i[q]),
        .msg_i        (pe_msg_i[q]),
        .msg_ready_o  (pe_msg_ready_o[q]),
        .link_valid_o (pe_valid_o[q]),
        .link_data_o  (pe_data_o[q]),
        .link_side_o  (pe_side_o[q]),
        .link_credit_i(pe_credit_i[q]),
        .fence_i      (pe_fence_i[q]),
        .clear_i      (pe_clear_i[q]),
        .quiet_o      (pe_quiet_o[q])
    );
  end

  always_comb begin
    pe_pkt_grant_o = '0;
    pe_beat_pop_o  = '0;
    for (int unsigned q = 0; q < Pes; q++) begin
      pe_pkt_grant_o |= pe_grant[q];
      pe_beat_pop_o  |= pe_pop[q];
    end
  end

  crn_xbar_ledger #(
      .Cfg(Cfg)
  ) u_ledger (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sw_cfg_i       (sw_cfg_i),
      .charge_valid_i (charge_valid),
      .charge_credit_i(charge_credit),
      .charge_req_i   (charge_req),
      .charge_len_i   (charge_len),
      .backlog_i      (backlog),
      .stalled_i      (stalled),
      .free_i         (free),
      .clear_i        (req_clear_i),
      .credit_o       (credit),
      .positive_o     (positive),
      .round_o        (round),
      .age_o          (age),
      .ahead_o        (ahead)
  );

`ifndef SYNTHESIS
  // a stream's packets and beats are taken by one link at a time
  for (genvar s = 0; s < Streams; s++) begin : gen_pe_sva
    pe_one_link :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        $onehot0({pe_grant[1][s], pe_grant[0][s]}) && $onehot0({pe_pop[1][s], pe_pop[0][s]}));
  end
`endif

endmodule
