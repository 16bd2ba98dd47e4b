module crn_contain #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    parameter type sub_req_t = crn_pkg::crn_sub_req_t,
    parameter type sub_rsp_t = crn_pkg::crn_sub_rsp_t,
    parameter type mem_req_t = crn_pkg::crn_mem_req_t,
    parameter type mem_rsp_t = crn_pkg::crn_mem_rsp_t,
    localparam int unsigned NumAcq = Cfg.acq_ports,
    localparam int unsigned NumPe = Cfg.pe_ports,
    localparam int unsigned NumMem = Cfg.mem_ports,
    localparam int unsigned NumCtx = Cfg.port_max_circuits,
    localparam int unsigned NumErr = 2,
    localparam int unsigned NumPorts = crn_pkg::ContainPorts,
    localparam int unsigned NumResets = crn_pkg::ContainResets
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     [NumAcq-1:0]                       acq_valid_i,
    input crn_pkg::crn_acq_side_t   [NumAcq-1:0]                       acq_side_i,
    input logic                     [NumAcq-1:0][crn_pkg::MsgBits-1:0] acq_data_i,
    input crn_pkg::crn_acq_credit_t [NumAcq-1:0]                       acq_credit_i,
    input logic                     [NumAcq-1:0]                       acq_ctl_valid_i,
    input crn_pkg::crn_acq_ctl_t    [NumAcq-1:0]                       acq_ctl_i,

    input crn_pkg::crn_pe_credit_t [NumPe-1:0] pe_credit_i,
    input logic                    [NumPe-1:0] pe_valid_i,
    input crn_pkg::crn_pe_side_t   [NumPe-1:0] pe_side_i,

    input sub_req_t             host_req_i,
    input sub_rsp_t             host_rsp_i,
    input sub_req_t [NumPe-1:0] pe_req_i,
    input sub_rsp_t [NumPe-1:0] pe_rsp_i,

    input mem_req_t [NumMem-1:0] mem_req_i,
    input mem_rsp_t [NumMem-1:0] mem_rsp_i,

    input logic              [NumErr-1:0] err_valid_i,
    input crn_pkg::crn_err_t [NumErr-1:0] err_i,

    input crn_pkg::crn_circ_ctx_t  [NumMem-1:0][NumCtx-1:0] ctx_i,
    input crn_pkg::crn_ack_state_t [NumMem-1:0][NumCtx-1:0] ack_i,

    output logic        errlog_valid_o,
    output logic [63:0] errlog_o,
    input  logic        errlog_pop_i,
    output logic        err_irq_o,

    output logic [ NumPorts-1:0] port_clear_o,
    output logic [NumResets-1:0] port_rst_no,

    input crn_pkg::crn_sw_cfg_t sw_cfg_i,

    output logic [NumPorts-1:0] fence_o,
    input  logic [NumPorts-1:0] port_quiet_i,
    input  logic [NumPorts-1:0] port_enable_i,

    output logic                  contain_valid_o,
    output crn_pkg::crn_ctl_msg_t contain_msg_o,
    input  logic                  contain_ready_i,
    output logic [NumPorts-1:0]   contain_start_o
);

  import crn_pkg::*;

  // error sources, in this order
  localparam int unsigned AxiChannels = 3;
  localparam int unsigned MemChannels = 2;
  localparam int unsigned PeLanes = 2;
  localparam int unsigned SrcAcq = 0;
  localparam int unsigned SrcPe = SrcAcq + NumAcq;
  localparam int unsigned SrcAxi = SrcPe + PeLanes * NumPe;
  localparam int unsigned SrcMem = SrcAxi + AxiChannels * (NumPe + 1);
  localparam int unsigned SrcErr = SrcMem + MemChannels * NumMem;
  localparam int unsigned SrcCircuit = SrcErr + NumErr;
  localparam int unsigned Sources = SrcCircuit + NumMem * NumCtx;
  localparam int unsigned StreamIdBits = MemIdBits - 1;

  logic     [Sources-1:0] event_valid;
  crn_err_t [Sources-1:0] event_err;

  // acquisition links
  for (genvar port = 0; port < NumAcq; port++) begin : gen_acq
    crn_contain_acq #(
        .Cfg (Cfg),
        .Port(port)
    ) u_acq (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (acq_valid_i[port]),
        .side_i     (acq_side_i[port]),
        .data_i     (acq_data_i[port]),
        .credit_i   (acq_credit_i[port]),
        .ctl_valid_i(acq_ctl_valid_i[port]),
        .ctl_i      (acq_ctl_i[port]),
        .err_valid_o(event_valid[SrcAcq+port]),
        .err_o      (event_err[SrcAcq+port]),
        .clear_i    (port_clear_o[PortAcq0+port])
    );
  end

  // processing link credits
  for (genvar port = 0; port < NumPe; port++) begin : gen_pe
    crn_contain_pe #(
        .Cfg (Cfg),
        .Port(port)
    ) u_pe (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .credit_i   (pe_credit_i[port]),
        .valid_i    (pe_valid_i[port]),
        .side_i     (pe_side_i[port]),
        .err_valid_o(event_valid[SrcPe+PeLanes*port+:PeLanes]),
        .err_o      (event_err[SrcPe+PeLanes*port+:PeLanes]),
        .clear_i    (port_clear_o[PortPe0+port])
    );
  end

  // axi4 subordinates, host first
  crn_contain_axi #(
      .Cfg  (Cfg),
      .req_t(sub_req_t),
      .rsp_t(sub_rsp_t),
      .Port (int'(PortHost))
  ) u_axi_host (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (host_req_i),
      .rsp_i      (host_rsp_i),
      .err_valid_o(event_valid[SrcAxi+:AxiChannels]),
      .err_o      (event_err[SrcAxi+:AxiChannels]),
      .clear_i    (port_clear_o[PortHost])
  );

  for (genvar port = 0; port < NumPe; port++) begin : gen_axi_pe
    crn_contain_axi #(
        .Cfg  (Cfg),
        .req_t(sub_req_t),
        .rsp_t(sub_rsp_t),
        .Port (PortPe0 + port)
    ) u_axi (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (pe_req_i[port]),
        .rsp_i      (pe_rsp_i[port]),
        .err_valid_o(event_valid[SrcAxi+AxiChannels*(port+1)+:AxiChannels]),
        .err_o      (event_err[SrcAxi+AxiChannels*(port+1)+:AxiChannels]),
        .clear_i    (port_clear_o[PortPe0+port])
    );
  end

  // memory managers
  for (genvar port = 0; port < NumMem; port++) begin : gen_mem
    crn_contain_mem #(
        .Cfg      (Cfg),
        .mem_req_t(mem_req_t),
        .mem_rsp_t(mem_rsp_t),
        .Port     (port)
    ) u_mem (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (mem_req_i[port]),
        .rsp_i      (mem_rsp_i[port]),
        .err_valid_o(event_valid[SrcMem+MemChannels*port+:MemChannels]),
        .err_o      (event_err[SrcMem+MemChannels*port+:MemChannels]),
        .clear_i    (port_clear_o[PortMem0+port])
    );
  end

  // timeouts reported by other units
  logic [NumErr-1:0] err_valid_q;
  crn_err_t [NumErr-1:0] err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= '0;
      err_q       <= '0;
    end else begin
      err_valid_q <= err_valid_i;
      err_q       <= err_i;
    end
  end

  assign event_valid[SrcErr+:NumErr] = err_valid_q;
  assign event_err[SrcErr+:NumErr]   = err_q;

  // circuit write timeouts, logged when the timeout flag rises
  logic [NumMem-1:0][NumCtx-1:0] timeout_q;
  logic [NumMem-1:0][NumCtx-1:0] timeout_seen_q;
  logic [NumMem-1:0][NumCtx-1:0][StreamBits-1:0] stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q      <= '0;
      timeout_seen_q <= '0;
      stream_q       <= '0;
    end else begin
      timeout_seen_q <= timeout_q;
      for (int unsigned port = 0; port < NumMem; port++) begin
        for (int unsigned circuit = 0; circuit < NumCtx; circuit++) begin
          timeout_q[port][circuit] <= ack_i[port][circuit].timeout;
          stream_q[port][circuit]  <= ctx_i[port][circuit].stream;
        end
      end
    end
  end

  for (genvar port = 0; port < NumMem; port++) begin : gen_circuit_port
    for (genvar circuit = 0; circuit < NumCtx; circuit++) begin : gen_circuit
      assign event_valid[SrcCircuit+NumCtx*port+circuit] =
          timeout_q[port][circuit] && !timeout_seen_q[port][circuit];
      assign event_err[SrcCircuit+NumCtx*port+circuit] = '{
              cause: ErrMemTimeout,
              port: PortIdBits'(PortMem0 + port),
              info: ErrInfoBits'({1'b1, StreamIdBits'(stream_q[port][circuit])})
          };
    end
  end

  // error log
  crn_contain_log #(
      .Cfg    (Cfg),
      .Sources(Sources)
  ) u_log (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .event_valid_i (event_valid),
      .event_i       (event_err),
      .errlog_valid_o(errlog_valid_o),
      .errlog_o      (errlog_o),
      .errlog_pop_i  (errlog_pop_i),
      .err_irq_o     (err_irq_o)
  );

  // every error is logged, and an error of a port not yet fenced starts its sequence
  logic [NumPorts-1:0] port_break;

  always_comb begin
    port_break = '0;
    for (int unsigned source = 0; source < Sources; source++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        port_break[port] |= event_valid[source] && (event_err[source].port == PortIdBits'(port));
      end
    end
  end

  // containment sequence
  crn_contain_seq u_seq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .break_i    (port_break),
      .enable_i   (port_enable_i),
      .quiet_i    (port_quiet_i),
      .length_i   (sw_cfg_i.contain_reset_cycles),
      .fence_o    (fence_o),
      .clear_o    (port_clear_o),
      .rst_no     (port_rst_no),
      .msg_valid_o(contain_valid_o),
      .msg_o      (contain_msg_o),
      .msg_ready_i(contain_ready_i),
      .start_o    (contain_start_o)
  );

  logic unused_inputs;
  always_comb begin
    unused_inputs = ^{sw_cfg_i.weight, sw_cfg_i.quantum, sw_cfg_i.quota, sw_cfg_i.mem_timeout,
                      sw_cfg_i.mod_timeout, sw_cfg_i.bucket_interval, sw_cfg_i.bucket_depth,
                      sw_cfg_i.mem_top_pages};
    for (int unsigned port = 0; port < NumMem; port++) begin
      for (int unsigned circuit = 0; circuit < NumCtx; circuit++) begin
        unused_inputs ^= ^{ack_i[port][circuit].pending, ack_i[port][circuit].oldest,
                           ctx_i[port][circuit].valid, ctx_i[port][circuit].retiring,
                           ctx_i[port][circuit].slots};
      end
    end
  end

`ifndef SYNTHESIS
  // the reporting units name their own causes and ports
  tag_timeout_on_memory_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_i[0] |-> err_i[0].cause == ErrMemTimeout && err_i[0].port >= PortMem0 &&
      err_i[0].port < PortMem0 + PortIdBits'(NumMem));

  module_timeout_on_acquisition_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_i[1] |-> err_i[1].cause == ErrModuleTimeout &&
      err_i[1].port < PortAcq0 + PortIdBits'(NumAcq));
`endif

endmodule
