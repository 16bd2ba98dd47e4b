module crn_mem_br #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    parameter int unsigned Port = 0,
    parameter type mem_req_t = crn_pkg::crn_mem_req_t,
    parameter type mem_rsp_t = crn_pkg::crn_mem_rsp_t,
    localparam int unsigned Ctxs = Cfg.port_max_circuits
) (
    input logic clk_i,
    input logic rst_ni,

    output mem_req_t mem_req_o,
    input  mem_rsp_t mem_rsp_i,

    input logic               [Cfg.acq_ports-1:0]      desc_valid_i,
    input crn_pkg::crn_desc_t [Cfg.acq_ports-1:0]      desc_i,
    input logic               [Cfg.acq_ports-1:0][8:0] backlog_i,

    output logic [Cfg.acq_ports-1:0]      issue_o,
    output logic [Cfg.acq_ports-1:0][4:0] issue_beats_o,

    input crn_pkg::crn_circ_ctx_t [Ctxs-1:0] ctx_i,

    output logic [Ctxs-1:0]      circ_ready_o,
    output logic [Ctxs-1:0][4:0] circ_len_o,
    output logic [Ctxs-1:0][8:0] circ_backlog_o,

    input  logic                grant_valid_i,
    input  crn_pkg::crn_grant_t grant_i,
    output logic                grant_ready_o,

    input  logic [Cfg.acq_ports-1:0]                                 cdat_valid_i,
    input  logic [Cfg.acq_ports-1:0][           crn_pkg::DataBits-1:0] cdat_data_i,
    input  logic [Cfg.acq_ports-1:0]                                 cdat_last_i,
    input  logic [Cfg.acq_ports-1:0][crn_pkg::MemPortBits-1:0]       cdat_port_i,
    output logic [Cfg.acq_ports-1:0]                                 cdat_ready_o,

    input  logic            wb_valid_i,
    input  crn_pkg::crn_w_t wb_i,
    output logic            wb_ready_o,

    output logic                 rd_valid_o,
    output crn_pkg::crn_mem_r_t  rd_o,
    output logic                 wr_rsp_valid_o,
    output crn_pkg::crn_mem_b_t  wr_rsp_o,

    output crn_pkg::crn_ack_state_t [Ctxs-1:0] ack_o,

    input crn_pkg::crn_sw_cfg_t sw_cfg_i
);

endmodule
