module crn_switch
  import crn_pkg::*;
#(
    parameter crn_cfg_t Cfg = CrnCfgFull,
    parameter type sub_req_t = crn_sub_req_t,
    parameter type sub_rsp_t = crn_sub_rsp_t,
    parameter type mem_req_t = crn_mem_req_t,
    parameter type mem_rsp_t = crn_mem_rsp_t,
    parameter type lite_req_t = crn_lite_req_t,
    parameter type lite_rsp_t = crn_lite_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic            [Cfg.acq_ports-1:0]         acq_valid_i,
    input  logic            [Cfg.acq_ports-1:0][DataBits-1:0] acq_data_i,
    input  crn_acq_side_t   [Cfg.acq_ports-1:0]         acq_side_i,
    output crn_acq_credit_t [Cfg.acq_ports-1:0]         acq_credit_o,

    output logic         [Cfg.acq_ports-1:0] acq_ctl_valid_o,
    output crn_acq_ctl_t [Cfg.acq_ports-1:0] acq_ctl_o,
    input  logic         [Cfg.acq_ports-1:0] acq_ctl_credit_i,

    output logic           [Cfg.pe_ports-1:0]               pe_valid_o,
    output logic           [Cfg.pe_ports-1:0][DataBits-1:0] pe_data_o,
    output crn_pe_side_t   [Cfg.pe_ports-1:0]               pe_side_o,
    input  crn_pe_credit_t [Cfg.pe_ports-1:0]               pe_credit_i,

    input  sub_req_t                    host_req_i,
    output sub_rsp_t                    host_rsp_o,
    input  sub_req_t [Cfg.pe_ports-1:0] pe_req_i,
    output sub_rsp_t [Cfg.pe_ports-1:0] pe_rsp_o,

    input  lite_req_t       reg_req_i,
    output lite_rsp_t       reg_rsp_o,
    output logic      [2:0] irq_o,

    output mem_req_t [Cfg.mem_ports-1:0] mem_req_o,
    input  mem_rsp_t [Cfg.mem_ports-1:0] mem_rsp_i,

    input logic                trig_valid_i,
    input logic [MsgBits-1:0]  trig_event_i,

    output logic [ContainResets-1:0] port_rst_no
);

  localparam int unsigned NumAcq = Cfg.acq_ports;
  localparam int unsigned NumMem = Cfg.mem_ports;
  localparam int unsigned NumPe = Cfg.pe_ports;
  localparam int unsigned NumReq = Cfg.req_ports;
  localparam int unsigned NumCtx = Cfg.port_max_circuits;
  localparam int unsigned NumPaced = 4;
  localparam int unsigned NumEvents = 3;
  localparam int unsigned SlotBits = crn_slot_bits(Cfg);
  localparam int unsigned BacklogBits = crn_backlog_bits(Cfg);
  localparam int unsigned NumErr = 2;

  // switch settings
  crn_sw_cfg_t sw_cfg;

  // stream side
  logic            [NumAcq-1:0]                              resp_valid;
  crn_ctl_msg_t    [NumAcq-1:0]                              resp_msg;
  logic            [NumAcq-1:0]                              resp_ready;
  logic            [NumAcq-1:0][NumEvents-1:0]               event_valid;
  crn_ctl_msg_t    [NumAcq-1:0][NumEvents-1:0]               event_msg;
  logic            [NumAcq-1:0][NumEvents-1:0]               event_ready;
  logic            [NumAcq-1:0][NumPaced-1:0]                pace_req;
  logic            [NumAcq-1:0][NumPaced-1:0]                pace_grant;
  logic            [NumAcq-1:0]                              barrier_valid;
  crn_barrier_t    [NumAcq-1:0]                              barrier;
  logic            [NumAcq-1:0]                              barrier_ready;
  crn_circ_entry_t [NumAcq-1:0]                              entry_next;
  logic            [NumAcq-1:0]                              entry_pending;
  logic            [NumAcq-1:0]                              entry_apply;
  logic            [NumAcq-1:0]                              arm;
  logic            [NumAcq-1:0]                              stop;
  logic            [NumAcq-1:0]                              flush;
  logic            [NumAcq-1:0][1:0]                         reg_return;
  logic            [NumAcq-1:0][NumMem-1:0]                  desc_valid;
  crn_desc_t       [NumAcq-1:0][NumMem-1:0]                  desc;
  logic            [NumAcq-1:0][NumMem-1:0]                  issue;
  logic            [NumAcq-1:0][NumMem-1:0][4:0]             issue_beats;
  logic            [NumAcq-1:0][NumMem-1:0][BacklogBits-1:0] backlog;
  logic            [NumAcq-1:0][NumMem-1:0]                  wdat_valid;
  logic            [NumAcq-1:0][NumMem-1:0][DataBits-1:0]    wdat_data;
  logic            [NumAcq-1:0][NumMem-1:0]                  wdat_last;
  logic            [NumAcq-1:0][NumMem-1:0]                  wdat_ready;
  logic            [NumAcq-1:0][NumMem-1:0]                  port_busy;
  logic            [NumAcq-1:0][SeqBits-1:0]                 accepted_seq;
  logic            [NumAcq-1:0][SeqBits-1:0]                 issued_seq;
  crn_ring_issue_t [NumAcq-1:0][NumMem-1:0]                  ring_issue;
  logic            [NumAcq-1:0]                              stop_done;
  logic            [NumAcq-1:0]                              flush_done;
  logic            [NumAcq-1:0]                              done_error;
  crn_stream_state_e [NumAcq-1:0]                            state;
  crn_trig_rec_t   [NumAcq-1:0]                              trig_rec;
  logic            [NumAcq-1:0][31:0]                        stat_discard;
  logic            [NumAcq-1:0]                              acq_trig_sent;
  logic            [MsgBits-1:0]                             acq_trig_ts;

  // circuits and memory ports
  logic            [NumAcq-1:0]                              commit;
  crn_circ_entry_t [NumAcq-1:0]                              commit_entry;
  logic            [NumAcq-1:0]                              commit_busy;
  logic            [NumAcq-1:0]                              commit_done;
  crn_reject_e     [NumAcq-1:0]                              commit_reject;
  crn_circ_ctx_t   [NumMem-1:0][NumCtx-1:0]                  ctx;
  logic            [NumMem-1:0]                              cal_valid;
  logic            [NumMem-1:0]                              cal_ctx;
  crn_ack_state_t  [NumMem-1:0][NumCtx-1:0]                  ack;
  logic            [NumMem-1:0][NumCtx-1:0]                  circ_ready;
  logic            [NumMem-1:0][NumCtx-1:0][4:0]             circ_len;
  logic            [NumMem-1:0][NumCtx-1:0][BacklogBits-1:0] circ_backlog;
  logic            [NumMem-1:0]                              grant_valid;
  crn_grant_t      [NumMem-1:0]                              grant;
  logic            [NumMem-1:0]                              grant_ready;
  logic            [NumMem-1:0]                              wb_valid;
  crn_w_t          [NumMem-1:0]                              wb;
  logic            [NumMem-1:0]                              wb_ready;
  logic            [NumMem-1:0][NumAcq-1:0]                  mem_issue;
  logic            [NumMem-1:0][NumAcq-1:0][4:0]             mem_issue_beats;
  logic            [NumMem-1:0][NumAcq-1:0]                  cdat_ready;

  // the ring arrays of the streams, seen from each memory port
  logic            [NumMem-1:0][NumAcq-1:0]                  ring_desc_valid;
  crn_desc_t       [NumMem-1:0][NumAcq-1:0]                  ring_desc;
  logic            [NumMem-1:0][NumAcq-1:0][BacklogBits-1:0] ring_backlog;
  logic            [NumMem-1:0][NumAcq-1:0]                  ring_wdat_valid;
  logic            [NumMem-1:0][NumAcq-1:0][DataBits-1:0]    ring_wdat_data;
  logic            [NumMem-1:0][NumAcq-1:0]                  ring_wdat_last;
  logic            [NumMem-1:0]                              rd_valid;
  crn_mem_r_t      [NumMem-1:0]                              rd;
  logic            [NumMem-1:0]                              wr_rsp_valid;
  crn_mem_b_t      [NumMem-1:0]                              wr_rsp;

  // requesters
  sub_req_t        [NumReq-1:0]                              sub_req;
  sub_rsp_t        [NumReq-1:0]                              sub_rsp;
  logic            [NumReq-1:0]                              tag_req;
  logic            [NumReq-1:0]                              tag_write;
  logic            [NumReq-1:0][MemPortBits-1:0]             tag_port;
  logic            [NumReq-1:0][SlotBits-1:0]                tag_slot;
  logic            [NumReq-1:0]                              tag_gnt;
  logic            [NumReq-1:0]                              tag_wait;
  logic            [NumReq-1:0]                              slot_wait;
  logic            [NumReq-1:0]                              req_held;
  logic            [NumReq-1:0][TagBits-1:0]                 tag_id;
  logic            [NumReq-1:0][NumMem-1:0]                  rob_valid;
  logic            [NumReq-1:0][NumMem-1:0][SlotBits-1:0]    rob_slot;
  logic            [NumReq-1:0][NumMem-1:0][BurstLenBits-1:0] rob_beat;
  logic            [NumReq-1:0][NumMem-1:0][DataBits-1:0]    rob_data;
  logic            [NumReq-1:0][NumMem-1:0][1:0]             rob_resp;
  logic            [NumReq-1:0][NumMem-1:0]                  bresp_valid;
  logic            [NumReq-1:0][NumMem-1:0][TagBits-1:0]     bresp_tag;
  logic            [NumReq-1:0][NumMem-1:0][1:0]             bresp_resp;
  logic            [NumReq-1:0]                              voq_valid;
  logic            [NumReq-1:0][MemPortBits-1:0]             voq_port;
  crn_mem_cmd_t    [NumReq-1:0]                              voq_cmd;
  logic            [NumReq-1:0]                              voq_ready;
  logic            [NumReq-1:0]                              req_wdat_valid;
  logic            [NumReq-1:0][MemPortBits-1:0]             req_wdat_port;
  crn_w_t          [NumReq-1:0]                              req_wdat;
  logic            [NumReq-1:0]                              req_wdat_ready;
  // The statistics read the tag owners. The busy flags are not read, because containment takes
  // the tracker's own quiet reports.
  logic            [Cfg.mem_tags-1:0][ReqBits-1:0]           tag_owner;
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [Cfg.mem_tags-1:0]                        tag_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // control side
  logic                                                      host_req_valid;
  crn_ctl_msg_t                                              host_req_msg;
  logic                                                      host_req_ready;
  logic                                                      host_rsp_valid;
  crn_ctl_msg_t                                              host_rsp_msg;
  logic                                                      host_event_valid;
  crn_ctl_msg_t                                              host_event_msg;
  logic                                                      host_event_ready;
  logic                                                      order_valid;
  crn_ctl_msg_t                                              order_msg;
  logic                                                      order_ready;
  logic                                      [NumAcq-1:0]    order_room;
  logic                                                      contain_valid;
  crn_ctl_msg_t                                              contain_msg;
  logic                                                      contain_ready;
  logic            [NumPe-1:0]                               pe_ctl_valid;
  crn_ctl_msg_t    [NumPe-1:0]                               pe_ctl_msg;
  logic            [NumPe-1:0]                               pe_ctl_ready;
  logic                                                      mod_open;
  logic            [StreamBits-1:0]                          mod_port;
  logic            [ModTagBits-1:0]                          mod_tag;
  logic                                                      mod_ready;
  logic                                                      mod_close;
  logic            [ModTagBits-1:0]                          mod_close_tag;
  logic                                                      mod_timeout;
  logic            [ModTagBits-1:0]                          mod_timeout_tag;
  logic            [NumErr-1:0]                              err_valid;
  crn_err_t        [NumErr-1:0]                              err;
  logic                                                      errlog_valid;
  logic            [63:0]                                    errlog;
  logic                                                      errlog_pop;
  logic                                                      err_irq;
  logic            [ContainPorts-1:0]                        port_clear;
  logic            [NumAcq-1:0][MsgBits-1:0]                 acq_msg_tap;

  // containment: fence, clear and the quiet report of every unit
  logic            [ContainPorts-1:0]                        fence;
  logic            [ContainPorts-1:0]                        port_quiet;
  logic            [ContainPorts-1:0]                        port_enable;
  logic            [ContainPorts-1:0]                        quiet_acq;
  logic            [ContainPorts-1:0]                        quiet_circuit;
  logic            [ContainPorts-1:0]                        quiet_order;
  logic            [ContainPorts-1:0]                        quiet_ctl;
  logic            [ContainPorts-1:0]                        quiet_regs;
  logic            [NumAcq-1:0]                              mem_stop;
  logic            [NumAcq-1:0][NumMem-1:0]                  ring_lost;
  crn_ack_state_t  [NumAcq-1:0][NumMem-1:0]                  ring_ack;
  logic            [NumAcq-1:0]                              ring_set;

  // containment of memory ports and requesters
  logic            [ContainPorts-1:0]                        quiet_mem_req;
  logic            [NumMem-1:0]                              mem_fence;
  logic            [NumMem-1:0]                              mem_clear;
  logic            [NumMem-1:0]                              mem_br_quiet;
  logic            [NumMem-1:0]                              mem_tag_quiet;
  logic            [NumReq-1:0]                              req_fence;
  logic            [NumReq-1:0]                              req_clear;
  logic            [NumReq-1:0]                              req_br_quiet;
  logic            [NumReq-1:0]                              req_tag_quiet;
  logic            [NumReq-1:0]                              req_queue_quiet;
  logic            [NumMem-1:0]                              tag_issue_valid;
  logic            [NumMem-1:0][TagBits-1:0]                 tag_issue;
  logic            [NumMem-1:0][BurstLenBits-1:0]            tag_issue_len;
  logic            [NumMem-1:0]                              tag_issue_drop;

  // requester 0 is the host, requesters 1 and 2 the engines
  function automatic int unsigned req_port(int unsigned r);
    req_port = (r == 0) ? int'(PortHost) : int'(PortPe0) + r - 1;
  endfunction

  assign mem_fence = fence[PortMem0+:NumMem];
  assign mem_clear = port_clear[PortMem0+:NumMem];

  for (genvar r = 0; r < NumReq; r++) begin : gen_req_contain
    assign req_fence[r] = fence[req_port(r)];
    assign req_clear[r] = port_clear[req_port(r)];
  end

  always_comb begin
    quiet_mem_req = '1;
    for (int unsigned m = 0; m < NumMem; m++) begin
      quiet_mem_req[int'(PortMem0)+m] = mem_br_quiet[m] && mem_tag_quiet[m];
    end
    for (int unsigned r = 0; r < NumReq; r++) begin
      quiet_mem_req[req_port(r)] = req_br_quiet[r] && req_tag_quiet[r] && req_queue_quiet[r];
    end
  end

  // processing egress
  crn_circ_ctx_t   [NumPe-1:0][NumCtx-1:0]                   pe_ctx;
  logic            [NumPe-1:0]                               pe_cal_valid;
  logic            [NumPe-1:0]                               pe_cal_ctx;
  logic            [NumAcq-1:0][NumPe-1:0]                   pe_port_busy;
  logic            [NumAcq-1:0]                              pe_pkt_ready;
  logic            [NumAcq-1:0]                              pe_pkt_port;
  logic            [NumAcq-1:0][4:0]                         pe_pkt_len;
  logic            [NumAcq-1:0][BacklogBits-1:0]             pe_backlog;
  logic            [NumAcq-1:0]                              pe_pkt_grant;
  logic            [NumAcq-1:0]                              pe_beat_valid;
  logic            [NumAcq-1:0][DataBits-1:0]                pe_beat_data;
  logic            [NumAcq-1:0]                              pe_beat_pop;
  logic            [NumAcq-1:0]                              pe_abort;
  logic            [NumAcq-1:0][NumPe-1:0]                   pe_gap_valid;
  logic            [NumAcq-1:0][NumPe-1:0][PayloadBits-1:0]  pe_gap_seq;
  logic            [NumAcq-1:0][NumPe-1:0]                   pe_gap_ready;

  // containment of the processing ports
  logic            [NumPe-1:0]                               pe_quiet;
  logic            [ContainPorts-1:0]                        quiet_pe;

  // statistics and per-port settings
  crn_acq_stat_t   [NumAcq-1:0]                              acq_stat;
  logic            [BucketSources-1:0]                       bucket_hold;
  crn_stat_snap_t                                            stats_snap;
  logic            [StatWordBits-1:0]                        stats_rd_word;
  logic            [LiteDataBits-1:0]                        stats_rd_data;
  logic                                                      stats_rd_hit;
  logic                                                      stats_rd_ready;
  logic            [StatWordBits-1:0]                        stats_wr_word;
  logic                                                      stats_wr_hit;
  logic            [ContainPorts-1:0]                        contain_start;

  assign port_quiet = quiet_acq & quiet_circuit & quiet_order & quiet_ctl & quiet_regs &
      quiet_mem_req & quiet_pe;
  assign quiet_acq[ContainPorts-1:NumAcq] = '1;
  assign quiet_circuit[ContainPorts-1:PortHost] = '1;
  for (genvar p = NumAcq; p < int'(PortPe0); p++) begin : gen_circuit_quiet
    assign quiet_circuit[p] = 1'b1;
  end
  assign quiet_order[ContainPorts-1:NumAcq] = '1;
  for (genvar p = NumAcq; p < ContainPorts; p++) begin : gen_ctl_quiet
    if ((p < int'(PortPe0)) || (p >= int'(PortPe0) + NumPe)) begin : gen_tie
      assign quiet_ctl[p] = 1'b1;
    end
  end
  assign quiet_regs[ContainPorts-1:NumAcq] = '1;

  // acquisition ports, with ring m of every stream on memory port m
  for (genvar s = 0; s < NumAcq; s++) begin : gen_acq
    for (genvar m = 0; m < NumMem; m++) begin : gen_ring
      assign issue[s][m]           = mem_issue[m][s];
      assign issue_beats[s][m]     = mem_issue_beats[m][s];
      assign wdat_ready[s][m]      = cdat_ready[m][s];
      assign ring_desc_valid[m][s] = desc_valid[s][m];
      assign ring_desc[m][s]       = desc[s][m];
      assign ring_backlog[m][s]    = backlog[s][m];
      assign ring_wdat_valid[m][s] = wdat_valid[s][m];
      assign ring_wdat_data[m][s]  = wdat_data[s][m];
      assign ring_wdat_last[m][s]  = wdat_last[s][m];
    end

    assign ring_set[s]    = entry_next[s].ring_set;
    assign acq_msg_tap[s] = acq_data_i[s][MsgBits-1:0];

    crn_acq_in #(
        .Cfg   (Cfg),
        .Stream(s)
    ) u_acq_in (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .link_valid_i   (acq_valid_i[s]),
        .link_data_i    (acq_data_i[s]),
        .link_side_i    (acq_side_i[s]),
        .link_credit_o  (acq_credit_o[s]),
        .resp_valid_o   (resp_valid[s]),
        .resp_msg_o     (resp_msg[s]),
        .resp_ready_i   (resp_ready[s]),
        .event_valid_o  (event_valid[s]),
        .event_msg_o    (event_msg[s]),
        .event_ready_i  (event_ready[s]),
        .barrier_valid_o(barrier_valid[s]),
        .barrier_o      (barrier[s]),
        .barrier_ready_i(barrier_ready[s]),
        .pace_req_o     (pace_req[s]),
        .pace_grant_i   (pace_grant[s]),
        .trig_sent_i    (acq_trig_sent[s]),
        .trig_ts_i      (acq_trig_ts),
        .entry_next_i   (entry_next[s]),
        .entry_pending_i(entry_pending[s]),
        .entry_apply_o  (entry_apply[s]),
        .arm_i          (arm[s]),
        .stop_i         (stop[s]),
        .flush_i        (flush[s]),
        .reg_return_o   (reg_return[s]),
        .desc_valid_o   (desc_valid[s]),
        .desc_o         (desc[s]),
        .issue_i        (issue[s]),
        .issue_beats_i  (issue_beats[s]),
        .backlog_o      (backlog[s]),
        .wdat_valid_o   (wdat_valid[s]),
        .wdat_data_o    (wdat_data[s]),
        .wdat_last_o    (wdat_last[s]),
        .wdat_ready_i   (wdat_ready[s]),
        .port_busy_o    (port_busy[s]),
        .pe_pkt_ready_o (pe_pkt_ready[s]),
        .pe_pkt_port_o  (pe_pkt_port[s]),
        .pe_pkt_len_o   (pe_pkt_len[s]),
        .pe_backlog_o   (pe_backlog[s]),
        .pe_pkt_grant_i (pe_pkt_grant[s]),
        .pe_beat_valid_o(pe_beat_valid[s]),
        .pe_beat_data_o (pe_beat_data[s]),
        .pe_beat_pop_i  (pe_beat_pop[s]),
        .pe_abort_o     (pe_abort[s]),
        .pe_gap_valid_o (pe_gap_valid[s]),
        .pe_gap_seq_o   (pe_gap_seq[s]),
        .pe_gap_ready_i (pe_gap_ready[s]),
        .pe_fence_i     (fence[PortPe0+:NumPe]),
        .pe_busy_o      (pe_port_busy[s]),
        .accepted_seq_o (accepted_seq[s]),
        .issued_seq_o   (issued_seq[s]),
        .ring_issue_o   (ring_issue[s]),
        .stop_done_i    (stop_done[s]),
        .done_error_i   (done_error[s]),
        .state_o        (state[s]),
        .trig_rec_o     (trig_rec[s]),
        .stat_discard_o (stat_discard[s]),
        .stat_o         (acq_stat[s]),
        .fence_i        (fence[PortAcq0+s]),
        .clear_i        (port_clear[PortAcq0+s]),
        .quiet_o        (quiet_acq[s]),
        .teardown_i     (mem_stop[s]),
        .ring_lost_i    (ring_lost[s]),
        .ring_ack_i     (ring_ack[s]),
        .mem_fence_i    (fence[PortMem0+:NumMem]),
        .mem_quiet_i    (mem_br_quiet)
    );
  end

  // circuit table and calendars
  crn_circuit #(
      .Cfg(Cfg)
  ) u_circuit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .commit_i       (commit),
      .commit_entry_i (commit_entry),
      .commit_busy_o  (commit_busy),
      .commit_done_o  (commit_done),
      .commit_reject_o(commit_reject),
      .entry_next_o   (entry_next),
      .entry_pending_o(entry_pending),
      .entry_apply_i  (entry_apply),
      .acq_port_busy_i(port_busy),
      .ack_i          (ack),
      .pe_port_busy_i (pe_port_busy),
      .ctx_o          (ctx),
      .cal_valid_o    (cal_valid),
      .cal_ctx_o      (cal_ctx),
      .pe_ctx_o       (pe_ctx),
      .pe_cal_valid_o (pe_cal_valid),
      .pe_cal_ctx_o   (pe_cal_ctx),
      .stream_fence_i (fence[PortAcq0+:NumAcq]),
      .mem_fence_i    (fence[PortMem0+:NumMem]),
      .mem_clear_i    (port_clear[PortMem0+:NumMem]),
      .pe_fence_i     (fence[PortPe0+:NumPe]),
      .pe_clear_i     (port_clear[PortPe0+:NumPe]),
      .quiet_o        (quiet_circuit[NumAcq-1:0]),
      .pe_quiet_o     (quiet_circuit[PortPe0+:NumPe]),
      .mem_stop_o     (mem_stop),
      .ring_lost_o    (ring_lost),
      .ring_ack_o     (ring_ack)
  );

  // egress scheduling, queues and write buffer
  crn_xbar #(
      .Cfg(Cfg)
  ) u_xbar (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctx_i         (ctx),
      .cal_valid_i   (cal_valid),
      .cal_ctx_i     (cal_ctx),
      .circ_ready_i  (circ_ready),
      .circ_len_i    (circ_len),
      .circ_backlog_i(circ_backlog),
      .grant_valid_o (grant_valid),
      .grant_o       (grant),
      .grant_ready_i (grant_ready),
      .wb_valid_o    (wb_valid),
      .wb_o          (wb),
      .wb_ready_i    (wb_ready),
      .voq_valid_i   (voq_valid),
      .voq_port_i    (voq_port),
      .voq_cmd_i     (voq_cmd),
      .voq_ready_o   (voq_ready),
      .wdat_valid_i  (req_wdat_valid),
      .wdat_port_i   (req_wdat_port),
      .wdat_i        (req_wdat),
      .wdat_ready_o  (req_wdat_ready),
      .held_i        (req_held),
      .req_fence_i   (req_fence),
      .req_clear_i   (req_clear),
      .req_quiet_o   (req_queue_quiet),
      .sw_cfg_i      (sw_cfg),
      .pe_ctx_i       (pe_ctx),
      .pe_cal_valid_i (pe_cal_valid),
      .pe_cal_ctx_i   (pe_cal_ctx),
      .pe_pkt_ready_i (pe_pkt_ready),
      .pe_pkt_port_i  (pe_pkt_port),
      .pe_pkt_len_i   (pe_pkt_len),
      .pe_backlog_i   (pe_backlog),
      .pe_pkt_grant_o (pe_pkt_grant),
      .pe_beat_valid_i(pe_beat_valid),
      .pe_beat_data_i (pe_beat_data),
      .pe_beat_pop_o  (pe_beat_pop),
      .pe_abort_i     (pe_abort),
      .pe_gap_valid_i (pe_gap_valid),
      .pe_gap_seq_i   (pe_gap_seq),
      .pe_gap_ready_o (pe_gap_ready),
      .pe_msg_valid_i (pe_ctl_valid),
      .pe_msg_i       (pe_ctl_msg),
      .pe_msg_ready_o (pe_ctl_ready),
      .pe_valid_o     (pe_valid_o),
      .pe_data_o      (pe_data_o),
      .pe_side_o      (pe_side_o),
      .pe_credit_i    (pe_credit_i),
      .pe_fence_i     (fence[PortPe0+:NumPe]),
      .pe_clear_i     (port_clear[PortPe0+:NumPe]),
      .pe_quiet_o     (pe_quiet)
  );

  always_comb begin
    quiet_pe = '1;
    quiet_pe[PortPe0+:NumPe] = pe_quiet;
  end

  // memory ports
  for (genvar m = 0; m < NumMem; m++) begin : gen_mem
    crn_mem_br #(
        .Cfg      (Cfg),
        .Port     (m),
        .mem_req_t(mem_req_t),
        .mem_rsp_t(mem_rsp_t)
    ) u_mem_br (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .mem_req_o     (mem_req_o[m]),
        .mem_rsp_i     (mem_rsp_i[m]),
        .desc_valid_i  (ring_desc_valid[m]),
        .desc_i        (ring_desc[m]),
        .backlog_i     (ring_backlog[m]),
        .issue_o       (mem_issue[m]),
        .issue_beats_o (mem_issue_beats[m]),
        .ctx_i         (ctx[m]),
        .circ_ready_o  (circ_ready[m]),
        .circ_len_o    (circ_len[m]),
        .circ_backlog_o(circ_backlog[m]),
        .grant_valid_i (grant_valid[m]),
        .grant_i       (grant[m]),
        .grant_ready_o (grant_ready[m]),
        .cdat_valid_i  (ring_wdat_valid[m]),
        .cdat_data_i   (ring_wdat_data[m]),
        .cdat_last_i   (ring_wdat_last[m]),
        .cdat_ready_o  (cdat_ready[m]),
        .wb_valid_i    (wb_valid[m]),
        .wb_i          (wb[m]),
        .wb_ready_o    (wb_ready[m]),
        .rd_valid_o    (rd_valid[m]),
        .rd_o          (rd[m]),
        .wr_rsp_valid_o(wr_rsp_valid[m]),
        .wr_rsp_o      (wr_rsp[m]),
        .ack_o         (ack[m]),
        .tag_issue_valid_o(tag_issue_valid[m]),
        .tag_issue_o   (tag_issue[m]),
        .tag_issue_len_o(tag_issue_len[m]),
        .tag_issue_drop_o(tag_issue_drop[m]),
        .fence_i       (mem_fence[m]),
        .clear_i       (mem_clear[m]),
        .req_fence_i   (req_fence),
        .acq_fence_i   (fence[PortAcq0+:NumAcq]),
        .quiet_o       (mem_br_quiet[m]),
        .sw_cfg_i      (sw_cfg)
    );
  end

  // host and processing access
  assign sub_req[0] = host_req_i;
  assign host_rsp_o = sub_rsp[0];

  for (genvar q = 0; q < NumPe; q++) begin : gen_pe_sub
    assign sub_req[1+q] = pe_req_i[q];
    assign pe_rsp_o[q]  = sub_rsp[1+q];
  end

  for (genvar r = 0; r < NumReq; r++) begin : gen_req
    crn_req_br #(
        .Cfg      (Cfg),
        .Requester(r),
        .sub_req_t(sub_req_t),
        .sub_rsp_t(sub_rsp_t)
    ) u_req_br (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .sub_req_i   (sub_req[r]),
        .sub_rsp_o   (sub_rsp[r]),
        .tag_req_o   (tag_req[r]),
        .tag_write_o (tag_write[r]),
        .tag_port_o  (tag_port[r]),
        .tag_slot_o  (tag_slot[r]),
        .tag_gnt_i   (tag_gnt[r]),
        .tag_id_i    (tag_id[r]),
        .slot_wait_o (slot_wait[r]),
        .rob_valid_i (rob_valid[r]),
        .rob_slot_i  (rob_slot[r]),
        .rob_beat_i  (rob_beat[r]),
        .rob_data_i  (rob_data[r]),
        .rob_resp_i  (rob_resp[r]),
        .bresp_valid_i(bresp_valid[r]),
        .bresp_tag_i (bresp_tag[r]),
        .bresp_resp_i(bresp_resp[r]),
        .voq_valid_o (voq_valid[r]),
        .voq_port_o  (voq_port[r]),
        .voq_cmd_o   (voq_cmd[r]),
        .voq_ready_i (voq_ready[r]),
        .wdat_valid_o(req_wdat_valid[r]),
        .wdat_port_o (req_wdat_port[r]),
        .wdat_o      (req_wdat[r]),
        .wdat_ready_i(req_wdat_ready[r]),
        .fence_i     (req_fence[r]),
        .clear_i     (req_clear[r]),
        .quiet_o     (req_br_quiet[r]),
        .sw_cfg_i    (sw_cfg)
    );
  end

  // requesters held back by their tags or reorder slots
  assign req_held = tag_wait | slot_wait;

  // tags and completions
  crn_tracker #(
      .Cfg(Cfg)
  ) u_tracker (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tag_req_i        (tag_req),
      .tag_write_i      (tag_write),
      .tag_port_i       (tag_port),
      .tag_slot_i       (tag_slot),
      .tag_gnt_o        (tag_gnt),
      .tag_wait_o       (tag_wait),
      .tag_id_o         (tag_id),
      .rd_valid_i       (rd_valid),
      .rd_i             (rd),
      .rob_valid_o      (rob_valid),
      .rob_slot_o       (rob_slot),
      .rob_beat_o       (rob_beat),
      .rob_data_o       (rob_data),
      .rob_resp_o       (rob_resp),
      .wr_rsp_valid_i   (wr_rsp_valid),
      .wr_rsp_i         (wr_rsp),
      .bresp_valid_o    (bresp_valid),
      .bresp_tag_o      (bresp_tag),
      .bresp_resp_o     (bresp_resp),
      .mod_open_i       (mod_open),
      .mod_port_i       (mod_port),
      .mod_tag_o        (mod_tag),
      .mod_ready_o      (mod_ready),
      .mod_close_i      (mod_close),
      .mod_close_tag_i  (mod_close_tag),
      .mod_timeout_o    (mod_timeout),
      .mod_timeout_tag_o(mod_timeout_tag),
      .issue_valid_i    (tag_issue_valid),
      .issue_tag_i      (tag_issue),
      .issue_len_i      (tag_issue_len),
      .issue_drop_i     (tag_issue_drop),
      .mem_fence_i      (mem_fence),
      .mem_clear_i      (mem_clear),
      .mem_quiet_o      (mem_tag_quiet),
      .req_fence_i      (req_fence),
      .req_clear_i      (req_clear),
      .req_quiet_o      (req_tag_quiet),
      .tag_busy_o       (tag_busy),
      .tag_owner_o      (tag_owner),
      .err_valid_o      (err_valid[0]),
      .err_o            (err[0]),
      .sw_cfg_i         (sw_cfg)
  );

  // control network
  crn_ctl_net #(
      .Cfg(Cfg)
  ) u_ctl_net (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .resp_valid_i      (resp_valid),
      .resp_msg_i        (resp_msg),
      .resp_ready_o      (resp_ready),
      .event_valid_i     (event_valid),
      .event_msg_i       (event_msg),
      .event_ready_o     (event_ready),
      .pace_req_i        (pace_req),
      .pace_grant_o      (pace_grant),
      .host_req_valid_i  (host_req_valid),
      .host_req_msg_i    (host_req_msg),
      .host_req_ready_o  (host_req_ready),
      .order_valid_i     (order_valid),
      .order_msg_i       (order_msg),
      .order_room_o      (order_room),
      .order_ready_o     (order_ready),
      .contain_valid_i   (contain_valid),
      .contain_msg_i     (contain_msg),
      .contain_ready_o   (contain_ready),
      .acq_ctl_valid_o   (acq_ctl_valid_o),
      .acq_ctl_o         (acq_ctl_o),
      .acq_ctl_credit_i  (acq_ctl_credit_i),
      .pe_ctl_valid_o    (pe_ctl_valid),
      .pe_ctl_msg_o      (pe_ctl_msg),
      .pe_ctl_ready_i    (pe_ctl_ready),
      .host_rsp_valid_o  (host_rsp_valid),
      .host_rsp_msg_o    (host_rsp_msg),
      .host_event_valid_o(host_event_valid),
      .host_event_msg_o  (host_event_msg),
      .host_event_ready_i(host_event_ready),
      .trig_valid_i      (trig_valid_i),
      .trig_event_i      (trig_event_i),
      .acq_trig_sent_o   (acq_trig_sent),
      .acq_trig_ts_o     (acq_trig_ts),
      .bucket_hold_o     (bucket_hold),
      .sw_cfg_i          (sw_cfg),
      .fence_i           (fence[PortAcq0+:NumAcq]),
      .clear_i           (port_clear[PortAcq0+:NumAcq]),
      .quiet_o           (quiet_ctl[NumAcq-1:0]),
      .pe_fence_i        (fence[PortPe0+:NumPe]),
      .pe_quiet_o        (quiet_ctl[PortPe0+:NumPe])
  );

  // barriers
  crn_order #(
      .Cfg(Cfg)
  ) u_order (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .barrier_valid_i(barrier_valid),
      .barrier_i      (barrier),
      .barrier_ready_o(barrier_ready),
      .issued_seq_i   (issued_seq),
      .ring_issue_i   (ring_issue),
      .ctx_i          (ctx),
      .ack_i          (ack),
      .arm_i          (arm),
      .accepted_seq_i (accepted_seq),
      .ring_set_i     (ring_set),
      .entry_pending_i(entry_pending),
      .entry_apply_i  (entry_apply),
      .stop_done_o    (stop_done),
      .flush_done_o   (flush_done),
      .done_error_o   (done_error),
      .msg_valid_o    (order_valid),
      .msg_o          (order_msg),
      .msg_ready_i    (order_ready),
      .msg_room_i     (order_room),
      .stream_fence_i (fence[PortAcq0+:NumAcq]),
      .mem_fence_i    (fence[PortMem0+:NumMem]),
      .quiet_o        (quiet_order[NumAcq-1:0])
  );

  // registers
  crn_regs #(
      .Cfg       (Cfg),
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reg_req_i         (reg_req_i),
      .reg_rsp_o         (reg_rsp_o),
      .irq_o             (irq_o),
      .commit_o          (commit),
      .commit_entry_o    (commit_entry),
      .commit_busy_i     (commit_busy),
      .commit_done_i     (commit_done),
      .commit_reject_i   (commit_reject),
      .arm_o             (arm),
      .stop_o            (stop),
      .flush_o           (flush),
      .reg_return_i      (reg_return),
      .state_i           (state),
      .trig_rec_i        (trig_rec),
      .accepted_seq_i    (accepted_seq),
      .stat_discard_i    (stat_discard),
      .entry_i           (entry_next),
      .entry_pending_i   (entry_pending),
      .entry_apply_i     (entry_apply),
      .stop_done_i       (stop_done),
      .flush_done_i      (flush_done),
      .done_error_i      (done_error),
      .host_req_valid_o  (host_req_valid),
      .host_req_msg_o    (host_req_msg),
      .host_req_ready_i  (host_req_ready),
      .host_rsp_valid_i  (host_rsp_valid),
      .host_rsp_msg_i    (host_rsp_msg),
      .host_event_valid_i(host_event_valid),
      .host_event_msg_i  (host_event_msg),
      .host_event_ready_o(host_event_ready),
      .mod_open_o        (mod_open),
      .mod_port_o        (mod_port),
      .mod_tag_i         (mod_tag),
      .mod_ready_i       (mod_ready),
      .mod_close_o       (mod_close),
      .mod_close_tag_o   (mod_close_tag),
      .mod_timeout_i     (mod_timeout),
      .mod_timeout_tag_i (mod_timeout_tag),
      .err_valid_o       (err_valid[1]),
      .err_o             (err[1]),
      .errlog_valid_i    (errlog_valid),
      .errlog_i          (errlog),
      .errlog_pop_o      (errlog_pop),
      .err_irq_i         (err_irq),
      .sw_cfg_o          (sw_cfg),
      .port_enable_o     (port_enable),
      .stats_snap_o      (stats_snap),
      .stats_rd_word_o   (stats_rd_word),
      .stats_rd_data_i   (stats_rd_data),
      .stats_rd_hit_i    (stats_rd_hit),
      .stats_rd_ready_i  (stats_rd_ready),
      .stats_wr_word_o   (stats_wr_word),
      .stats_wr_hit_i    (stats_wr_hit),
      .fence_i           (fence[PortAcq0+:NumAcq]),
      .quiet_o           (quiet_regs[NumAcq-1:0])
  );

  // statistics counters, fed by taps on the ports and the units
  crn_stats #(
      .Cfg      (Cfg),
      .sub_req_t(sub_req_t),
      .sub_rsp_t(sub_rsp_t),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_stats (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .acq_stat_i     (acq_stat),
      .mem_req_i      (mem_req_o),
      .mem_rsp_i      (mem_rsp_i),
      .sub_req_i      (sub_req),
      .sub_rsp_i      (sub_rsp),
      .pe_data_i      (pe_data_o),
      .pe_side_i      (pe_side_o),
      .barrier_i      (barrier),
      .bucket_hold_i  (bucket_hold),
      .tag_owner_i    (tag_owner),
      .tag_req_i      (tag_req),
      .tag_gnt_i      (tag_gnt),
      .pe_valid_i     (pe_valid_o),
      .resp_take_i    (resp_valid & resp_ready),
      .event_take_i   (event_valid & event_ready),
      .barrier_take_i (barrier_valid & barrier_ready),
      .host_req_take_i(host_req_valid && host_req_ready),
      .order_take_i   (order_valid && order_ready),
      .contain_take_i (contain_valid && contain_ready),
      .contain_start_i(contain_start),
      .snap_i         (stats_snap),
      .rd_word_i      (stats_rd_word),
      .rd_data_o      (stats_rd_data),
      .rd_hit_o       (stats_rd_hit),
      .rd_ready_o     (stats_rd_ready),
      .wr_word_i      (stats_wr_word),
      .wr_hit_o       (stats_wr_hit)
  );

  // protocol checkers and error log
  crn_contain #(
      .Cfg      (Cfg),
      .sub_req_t(sub_req_t),
      .sub_rsp_t(sub_rsp_t),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_contain (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .acq_valid_i    (acq_valid_i),
      .acq_side_i     (acq_side_i),
      .acq_data_i     (acq_msg_tap),
      .acq_credit_i   (acq_credit_o),
      .acq_ctl_valid_i(acq_ctl_valid_o),
      .acq_ctl_i      (acq_ctl_o),
      .pe_credit_i    (pe_credit_i),
      .pe_valid_i     (pe_valid_o),
      .pe_side_i      (pe_side_o),
      .host_req_i     (host_req_i),
      .host_rsp_i     (host_rsp_o),
      .pe_req_i       (pe_req_i),
      .pe_rsp_i       (pe_rsp_o),
      .mem_req_i      (mem_req_o),
      .mem_rsp_i      (mem_rsp_i),
      .err_valid_i    (err_valid),
      .err_i          (err),
      .ctx_i          (ctx),
      .ack_i          (ack),
      .errlog_valid_o (errlog_valid),
      .errlog_o       (errlog),
      .errlog_pop_i   (errlog_pop),
      .err_irq_o      (err_irq),
      .port_clear_o   (port_clear),
      .port_rst_no    (port_rst_no),
      .sw_cfg_i       (sw_cfg),
      .fence_o        (fence),
      .port_quiet_i   (port_quiet),
      .port_enable_i  (port_enable),
      .contain_valid_o(contain_valid),
      .contain_msg_o  (contain_msg),
      .contain_ready_i(contain_ready),
      .contain_start_o(contain_start)
  );

endmodule
