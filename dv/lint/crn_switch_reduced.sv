module crn_switch_reduced
  import crn_pkg::*;
#(
    localparam crn_cfg_t Cfg = CrnCfgReduced
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic            [Cfg.acq_ports-1:0]               acq_valid_i,
    input  logic            [Cfg.acq_ports-1:0][DataBits-1:0] acq_data_i,
    input  crn_acq_side_t   [Cfg.acq_ports-1:0]               acq_side_i,
    output crn_acq_credit_t [Cfg.acq_ports-1:0]               acq_credit_o,

    output logic         [Cfg.acq_ports-1:0] acq_ctl_valid_o,
    output crn_acq_ctl_t [Cfg.acq_ports-1:0] acq_ctl_o,
    input  logic         [Cfg.acq_ports-1:0] acq_ctl_credit_i,

    output logic           [Cfg.pe_ports-1:0]               pe_valid_o,
    output logic           [Cfg.pe_ports-1:0][DataBits-1:0] pe_data_o,
    output crn_pe_side_t   [Cfg.pe_ports-1:0]               pe_side_o,
    input  crn_pe_credit_t [Cfg.pe_ports-1:0]               pe_credit_i,

    input  crn_sub_req_t                    host_req_i,
    output crn_sub_rsp_t                    host_rsp_o,
    input  crn_sub_req_t [Cfg.pe_ports-1:0] pe_req_i,
    output crn_sub_rsp_t [Cfg.pe_ports-1:0] pe_rsp_o,

    input  crn_lite_req_t       reg_req_i,
    output crn_lite_rsp_t       reg_rsp_o,
    output logic          [2:0] irq_o,

    output crn_mem_req_t [Cfg.mem_ports-1:0] mem_req_o,
    input  crn_mem_rsp_t [Cfg.mem_ports-1:0] mem_rsp_i,

    input logic               trig_valid_i,
    input logic [MsgBits-1:0] trig_event_i,

    output logic [ContainResets-1:0] port_rst_no
);

  crn_switch #(
      .Cfg(Cfg)
  ) u_switch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .acq_valid_i     (acq_valid_i),
      .acq_data_i      (acq_data_i),
      .acq_side_i      (acq_side_i),
      .acq_credit_o    (acq_credit_o),
      .acq_ctl_valid_o (acq_ctl_valid_o),
      .acq_ctl_o       (acq_ctl_o),
      .acq_ctl_credit_i(acq_ctl_credit_i),
      .pe_valid_o      (pe_valid_o),
      .pe_data_o       (pe_data_o),
      .pe_side_o       (pe_side_o),
      .pe_credit_i     (pe_credit_i),
      .host_req_i      (host_req_i),
      .host_rsp_o      (host_rsp_o),
      .pe_req_i        (pe_req_i),
      .pe_rsp_o        (pe_rsp_o),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (reg_rsp_o),
      .irq_o           (irq_o),
      .mem_req_o       (mem_req_o),
      .mem_rsp_i       (mem_rsp_i),
      .trig_valid_i    (trig_valid_i),
      .trig_event_i    (trig_event_i),
      .port_rst_no     (port_rst_no)
  );

endmodule
