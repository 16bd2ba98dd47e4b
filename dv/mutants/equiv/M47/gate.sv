module m47_select (
    input  logic                [crn_pkg::StreamBits-1:0] ctx_stream_i,
    input  logic                [                    7:0] desc_valid_i,
    input  crn_pkg::crn_desc_t  [                    7:0] desc_i,
    input  logic                [                    7:0][8:0] backlog_i,
    output logic                                           select_valid_o,
    output crn_pkg::crn_desc_t                             select_desc_o,
    output logic                [                    8:0] select_backlog_o
);

  // the stream select of crn_mem_br_ctx at CrnCfgFull, eight streams
  localparam int unsigned Streams = 8;

  always_comb begin
    select_valid_o = 1'b1;
    select_desc_o = '0;
    select_backlog_o = '0;
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      if (ctx_stream_i == crn_pkg::StreamBits'(stream)) begin
        select_valid_o = desc_valid_i[stream];
        select_desc_o = desc_i[stream];
        select_backlog_o = backlog_i[stream];
      end
    end
  end

endmodule
