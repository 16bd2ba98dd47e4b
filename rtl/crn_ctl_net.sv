module crn_ctl_net
  import crn_pkg::*;
#(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    localparam int unsigned Acq = Cfg.acq_ports,
    localparam int unsigned Pe = Cfg.pe_ports,
    localparam int unsigned EventClasses = 1 + Pe,
    localparam int unsigned PacedClasses = 2 + Pe
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         [Acq-1:0] resp_valid_i,
    input  crn_ctl_msg_t [Acq-1:0] resp_msg_i,
    output logic         [Acq-1:0] resp_ready_o,

    input  logic         [Acq-1:0][EventClasses-1:0] event_valid_i,
    input  crn_ctl_msg_t [Acq-1:0][EventClasses-1:0] event_msg_i,
    output logic         [Acq-1:0][EventClasses-1:0] event_ready_o,

    input  logic [Acq-1:0][PacedClasses-1:0] pace_req_i,
    output logic [Acq-1:0][PacedClasses-1:0] pace_grant_o,

    input  logic         host_req_valid_i,
    input  crn_ctl_msg_t host_req_msg_i,
    output logic         host_req_ready_o,

    input  logic         order_valid_i,
    input  crn_ctl_msg_t order_msg_i,
    output logic         order_ready_o,
    output logic [Acq-1:0] order_room_o,

    input  logic         contain_valid_i,
    input  crn_ctl_msg_t contain_msg_i,
    output logic         contain_ready_o,

    output logic         [Acq-1:0] acq_ctl_valid_o,
    output crn_acq_ctl_t [Acq-1:0] acq_ctl_o,
    input  logic         [Acq-1:0] acq_ctl_credit_i,

    output logic         [Pe-1:0] pe_ctl_valid_o,
    output crn_ctl_msg_t [Pe-1:0] pe_ctl_msg_o,
    input  logic         [Pe-1:0] pe_ctl_ready_i,

    output logic         host_rsp_valid_o,
    output crn_ctl_msg_t host_rsp_msg_o,

    output logic         host_event_valid_o,
    output crn_ctl_msg_t host_event_msg_o,
    input  logic         host_event_ready_i,

    input logic               trig_valid_i,
    input logic [MsgBits-1:0] trig_event_i,

    output logic [    Acq-1:0] acq_trig_sent_o,
    output logic [MsgBits-1:0] acq_trig_ts_o,

    output logic [BucketSources-1:0] bucket_hold_o,

    // only the bucket fields are read here
    // verilator lint_off UNUSEDSIGNAL
    input crn_sw_cfg_t sw_cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic [Acq-1:0] fence_i,
    input  logic [Acq-1:0] clear_i,
    output logic [Acq-1:0] quiet_o,
    input  logic [ Pe-1:0] pe_fence_i,
    output logic [ Pe-1:0] pe_quiet_o
);

  localparam int unsigned Sources = 3;
  localparam int unsigned Dests = Acq + Pe;
  localparam int unsigned MsgWidth = $bits(crn_ctl_msg_t);
  localparam int unsigned QueueCountBits = $clog2(Cfg.ctl_queue_depth + 1);
  localparam int unsigned CreditBits = 8;
  localparam int unsigned TrigShared = Cfg.trig_stages - 1;
  localparam int unsigned IntervalBits = $bits(sw_cfg_i.bucket_interval[0]);
  localparam int unsigned DepthBits = $bits(sw_cfg_i.bucket_depth[0]);
  localparam int unsigned ClassHost = 0;
  localparam int unsigned PeSources = Acq + Sources;

  // virtual queue sources: 0 registers, 1 ordering, 2 containment
  logic [Sources-1:0] in_valid;
  crn_ctl_msg_t [Sources-1:0] in_msg;
  logic [Sources-1:0] in_open;
  logic [Sources-1:0] in_ready;
  logic [Sources-1:0][Dests-1:0] in_dest;
  logic [Sources-1:0][Dests-1:0] queue_push;
  logic [Sources-1:0][Dests-1:0] queue_push_ready;
  logic [Sources-1:0][Dests-1:0] queue_valid;
  logic [Sources-1:0][Dests-1:0] queue_pop;
  crn_ctl_msg_t [Sources-1:0][Dests-1:0] queue_msg;
  logic [Sources-1:0][Dests-1:0][QueueCountBits-1:0] queue_count;

  logic host_ok;
  logic [Acq-1:0] pace_hold;

  logic [TrigShared-1:0] trig_valid_q;
  logic [TrigShared-1:0][MsgBits-1:0] trig_data_q;
  logic trig_fire;
  logic [MsgBits-1:0] trig_word;
  logic [MsgBits-1:0] acq_trig_ts_q;

  logic [Acq-1:0] link_send;
  logic [Acq-1:0] link_valid_q;
  logic [Acq-1:0] link_trig_q;
  logic [Acq-1:0] link_trig_shown;
  logic [Acq-1:0][MsgBits-1:0] link_data_q;
  logic [Acq-1:0][CreditBits-1:0] credit_q;

  logic [Pe-1:0] pe_valid_q;
  crn_ctl_msg_t [Pe-1:0] pe_msg_q;

  logic host_event_valid_q;
  crn_ctl_msg_t host_event_msg_q;
  logic host_rsp_valid_q;
  crn_ctl_msg_t host_rsp_msg_q;

  function automatic logic [Dests-1:0] dest_of(logic [NodeBits-1:0] node);
    logic [Dests-1:0] select;
    for (int unsigned a = 0; a < Acq; a++) begin
      select[a] = (node == NodeBits'(a));
    end
    for (int unsigned q = 0; q < Pe; q++) begin
      select[Acq+q] = (node == NodeBits'(NodePe0) + NodeBits'(q));
    end
    return select;
  endfunction

  // virtual queues
  assign in_valid = {contain_valid_i, order_valid_i, host_req_valid_i};
  assign in_msg = {contain_msg_i, order_msg_i, host_req_msg_i};
  assign in_open = {1'b1, 1'b1, host_ok};
  assign {contain_ready_o, order_ready_o, host_req_ready_o} = in_ready;
  assign order_room_o = queue_push_ready[1][Acq-1:0];

  for (genvar x = 0; x < Sources; x++) begin : gen_source
    // a message for no known node is taken and dropped
    assign in_dest[x] = dest_of(in_msg[x].dst);
    assign in_ready[x] = in_open[x] &&
        ((in_dest[x] == '0) || ((in_dest[x] & queue_push_ready[x]) != '0));
    assign queue_push[x] = {Dests{in_valid[x] && in_open[x]}} & in_dest[x];

    for (genvar d = 0; d < Dests; d++) begin : gen_dest
      crn_fifo #(
          .Width(MsgWidth),
          .Depth(Cfg.ctl_queue_depth),
          .Ram  (1'b0)
      ) u_queue (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .clear_i     (1'b0),
          .push_valid_i(queue_push[x][d]),
          .push_ready_o(queue_push_ready[x][d]),
          .push_data_i (in_msg[x]),
          .pop_valid_o (queue_valid[x][d]),
          .pop_ready_i (queue_pop[x][d]),
          .pop_data_o  (queue_msg[x][d]),
          .count_o     (queue_count[x][d])
      );
    end
  end

  // token buckets, each with its own timer
  crn_ctl_net_bucket #(
      .IntervalBits(IntervalBits),
      .DepthBits   (DepthBits)
  ) u_host_bucket (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .interval_i(sw_cfg_i.bucket_interval[BucketHost]),
      .depth_i   (sw_cfg_i.bucket_depth[BucketHost]),
      .spend_i   (host_req_valid_i && host_req_ready_o),
      .ok_o      (host_ok)
  );

  for (genvar s = 0; s < Acq; s++) begin : gen_pace
    logic ok;
    logic [PacedClasses-1:0] grant;

    crn_ctl_net_bucket #(
        .IntervalBits(IntervalBits),
        .DepthBits   (DepthBits)
    ) u_bucket (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .interval_i(sw_cfg_i.bucket_interval[s]),
        .depth_i   (sw_cfg_i.bucket_depth[s]),
        .spend_i   (grant != '0),
        .ok_o      (ok)
    );

    crn_ctl_net_arb #(
        .Count(PacedClasses)
    ) u_arb (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (pace_req_i[s] & {PacedClasses{ok}}),
        .take_i(1'b1),
        .gnt_o (grant)
    );

    assign pace_grant_o[s] = grant;
    assign pace_hold[s] = (pace_req_i[s] != '0) && !ok;
  end

  // cycles held back by a bucket, for the statistics
  always_comb begin
    bucket_hold_o = '0;
    bucket_hold_o[Acq-1:0] = pace_hold;
    bucket_hold_o[BucketHost] = host_req_valid_i && !host_ok;
  end

  // trigger pipeline, the last stage is each link's output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_valid_q <= '0;
    end else begin
      trig_valid_q[0] <= trig_valid_i;
      for (int unsigned k = 1; k < TrigShared; k++) begin
        trig_valid_q[k] <= trig_valid_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    trig_data_q[0] <= trig_event_i;
    for (int unsigned k = 1; k < TrigShared; k++) begin
      trig_data_q[k] <= trig_data_q[k-1];
    end
  end

  assign trig_fire = trig_valid_q[TrigShared-1];
  assign trig_word = trig_data_q[TrigShared-1];

  always_ff @(posedge clk_i) begin
    if (trig_fire) begin
      acq_trig_ts_q <= trig_word;
    end
  end

  assign acq_trig_ts_o = acq_trig_ts_q;

  // acquisition control links
  for (genvar a = 0; a < Acq; a++) begin : gen_link
    logic open;
    logic [Sources-1:0] request;
    logic [Sources-1:0] grant;
    crn_ctl_msg_t msg;

    // a trigger word takes the cycle, the message waits and keeps its credit
    assign open = (credit_q[a] != '0) && !trig_fire && !fence_i[a];

    // messages for a fenced module are taken from the queues and dropped
    for (genvar x = 0; x < Sources; x++) begin : gen_request
      assign request[x] = queue_valid[x][a] && open;
      assign queue_pop[x][a] = grant[x] || (queue_valid[x][a] && fence_i[a]);
    end

    crn_ctl_net_arb #(
        .Count(Sources)
    ) u_arb (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (request),
        .take_i(1'b1),
        .gnt_o (grant)
    );

    always_comb begin
      msg = '0;
      for (int unsigned x = 0; x < Sources; x++) begin
        msg |= grant[x] ? queue_msg[x][a] : '0;
      end
    end

    assign link_send[a] = (grant != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        link_valid_q[a] <= 1'b0;
        link_trig_q[a]  <= 1'b0;
        credit_q[a]     <= '0;
      end else if (clear_i[a]) begin
        link_valid_q[a] <= 1'b0;
        link_trig_q[a]  <= 1'b0;
        credit_q[a]     <= '0;
      end else begin
        link_valid_q[a] <= (trig_fire && !fence_i[a]) || link_send[a];
        link_trig_q[a]  <= trig_fire && !fence_i[a];
        if (acq_ctl_credit_i[a] && !link_send[a]) begin
          // the count saturates, so a module must not advertise more than it holds
          if (credit_q[a] != '1) begin
            credit_q[a] <= credit_q[a] + 1'b1;
          end
        end else if (!acq_ctl_credit_i[a] && link_send[a]) begin
          credit_q[a] <= credit_q[a] - 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (trig_fire || link_send[a]) begin
        link_data_q[a] <= trig_fire ? trig_word : msg;
      end
    end

    always_comb begin
      quiet_o[a] = !link_valid_q[a];
      for (int unsigned x = 0; x < Sources; x++) begin
        quiet_o[a] &= !queue_valid[x][a];
      end
    end

    // A trigger word loaded in the cycle before the fence rises is withheld in the fence's first
    // cycle, and the port counts a trigger only on the word shown.
    assign link_trig_shown[a] = link_trig_q[a] && !fence_i[a];

    assign acq_ctl_valid_o[a] = link_trig_q[a] ? link_trig_shown[a] : link_valid_q[a];
    assign acq_ctl_o[a].trig  = link_trig_q[a];
    assign acq_ctl_o[a].data  = link_data_q[a];
    assign acq_trig_sent_o[a] = link_trig_shown[a];
  end

  // processing egress, events of the eight ports and the queues for the engine
  for (genvar q = 0; q < Pe; q++) begin : gen_pe
    localparam int unsigned Dest = Acq + q;
    localparam int unsigned Class = 1 + q;

    logic load;
    logic [PeSources-1:0] request;
    logic [PeSources-1:0] grant;
    crn_ctl_msg_t msg;

    assign load = !pe_valid_q[q] || pe_ctl_ready_i[q];

    for (genvar s = 0; s < Acq; s++) begin : gen_event
      assign request[s] = event_valid_i[s][Class] && load;
      assign event_ready_o[s][Class] = grant[s];
    end

    // the queues for a fenced engine are emptied, so a port-up notice never waits behind an
    // older one that the engine did not take
    for (genvar x = 0; x < Sources; x++) begin : gen_queue
      assign request[Acq+x] = queue_valid[x][Dest] && load && !pe_fence_i[q];
      assign queue_pop[x][Dest] = grant[Acq+x] || (queue_valid[x][Dest] && pe_fence_i[q]);
    end

    always_comb begin
      pe_quiet_o[q] = 1'b1;
      for (int unsigned x = 0; x < Sources; x++) begin
        pe_quiet_o[q] &= !queue_valid[x][Dest];
      end
    end

    crn_ctl_net_arb #(
        .Count(PeSources)
    ) u_arb (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (request),
        .take_i(1'b1),
        .gnt_o (grant)
    );

    always_comb begin
      msg = '0;
      for (int unsigned s = 0; s < Acq; s++) begin
        msg |= grant[s] ? event_msg_i[s][Class] : '0;
      end
      for (int unsigned x = 0; x < Sources; x++) begin
        msg |= grant[Acq+x] ? queue_msg[x][Dest] : '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pe_valid_q[q] <= 1'b0;
      end else if (load) begin
        pe_valid_q[q] <= (grant != '0);
      end
    end

    always_ff @(posedge clk_i) begin
      if (grant != '0) begin
        pe_msg_q[q] <= msg;
      end
    end
  end

  assign pe_ctl_valid_o = pe_valid_q;
  assign pe_ctl_msg_o   = pe_msg_q;

  // host events
  if (1) begin : gen_host_event
    logic load;
    logic [Acq-1:0] request;
    logic [Acq-1:0] grant;
    crn_ctl_msg_t msg;

    assign load = !host_event_valid_q || host_event_ready_i;

    for (genvar s = 0; s < Acq; s++) begin : gen_event
      assign request[s] = event_valid_i[s][ClassHost] && load;
      assign event_ready_o[s][ClassHost] = grant[s];
    end

    crn_ctl_net_arb #(
        .Count(Acq)
    ) u_arb (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (request),
        .take_i(1'b1),
        .gnt_o (grant)
    );

    always_comb begin
      msg = '0;
      for (int unsigned s = 0; s < Acq; s++) begin
        msg |= grant[s] ? event_msg_i[s][ClassHost] : '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        host_event_valid_q <= 1'b0;
      end else if (load) begin
        host_event_valid_q <= (grant != '0);
      end
    end

    always_ff @(posedge clk_i) begin
      if (grant != '0) begin
        host_event_msg_q <= msg;
      end
    end
  end

  assign host_event_valid_o = host_event_valid_q;
  assign host_event_msg_o   = host_event_msg_q;

  // host responses, always taken
  if (1) begin : gen_host_rsp
    logic [Acq-1:0] grant;
    crn_ctl_msg_t msg;

    crn_ctl_net_arb #(
        .Count(Acq)
    ) u_arb (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (resp_valid_i),
        .take_i(1'b1),
        .gnt_o (grant)
    );

    always_comb begin
      msg = '0;
      for (int unsigned s = 0; s < Acq; s++) begin
        msg |= grant[s] ? resp_msg_i[s] : '0;
      end
    end

    assign resp_ready_o = grant;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        host_rsp_valid_q <= 1'b0;
      end else begin
        host_rsp_valid_q <= (grant != '0);
      end
    end

    always_ff @(posedge clk_i) begin
      if (grant != '0) begin
        host_rsp_msg_q <= msg;
      end
    end
  end

  assign host_rsp_valid_o = host_rsp_valid_q;
  assign host_rsp_msg_o   = host_rsp_msg_q;

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.trig_stages >= 2)
    else $fatal(1, "trigger pipeline needs two stages");
    assert (Acq <= NodePe0)
    else $fatal(1, "acquisition nodes overlap the processing nodes");
    assert (Acq <= BucketHost)
    else $fatal(1, "acquisition buckets overlap the host bucket");
  end

  for (genvar a = 0; a < Acq; a++) begin : gen_link_checks
    nothing_sent_while_fenced :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fence_i[a] |-> !link_send[a]);
    send_has_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) link_send[a] |-> credit_q[a] != '0);
    trigger_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni) trig_fire |-> !link_send[a]);
    trigger_on_every_link :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        trig_fire && !fence_i[a] ##1 !fence_i[a] |-> acq_ctl_valid_o[a] && acq_ctl_o[a].trig &&
        acq_ctl_o[a].data == $past(
        trig_word
    ));
    trigger_only_when_fired :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        link_trig_q[a] |-> $past(trig_fire && !fence_i[a]));
    no_trigger_while_fenced :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fence_i[a] |-> !(acq_ctl_valid_o[a] && acq_ctl_o[a].trig) && !acq_trig_sent_o[a]);
    trigger_stamp_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        acq_trig_sent_o[a] |-> acq_trig_ts_o == acq_ctl_o[a].data);
    credit_not_saturated :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        acq_ctl_credit_i[a] && !link_send[a] |-> credit_q[a] != '1);
  end

  for (genvar q = 0; q < Pe; q++) begin : gen_pe_checks
    pe_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pe_ctl_valid_o[q] && !pe_ctl_ready_i[q] |=> pe_ctl_valid_o[q] && $stable(
        pe_ctl_msg_o[q]
    ));
  end

  host_event_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_event_valid_o && !host_event_ready_i |=> host_event_valid_o && $stable(
      host_event_msg_o
  ));
  event_ready_only_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (event_ready_o & ~event_valid_i) == '0);
  resp_one_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(resp_ready_o));
  order_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      order_valid_i && !order_ready_o |=> order_valid_i && $stable(
      order_msg_i
  ));
  contain_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      contain_valid_i && !contain_ready_o |=> contain_valid_i && $stable(
      contain_msg_i
  ));
  host_req_known_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_req_valid_i |-> in_dest[0] != '0);
  order_known_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_valid_i |-> in_dest[1] != '0);
  contain_known_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni) contain_valid_i |-> in_dest[2] != '0);

  for (genvar s = 0; s < Acq; s++) begin : gen_pace_checks
    pace_one_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pace_grant_o[s]));
    pace_grant_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (pace_grant_o[s] & ~pace_req_i[s]) == '0);
  end

  for (genvar x = 0; x < Sources; x++) begin : gen_queue_checks
    for (genvar d = 0; d < Dests; d++) begin : gen_dest
      queue_bounded :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          32'(queue_count[x][d]) <= Cfg.ctl_queue_depth);
    end
  end
`endif

endmodule
