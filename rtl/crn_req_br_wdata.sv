module crn_req_br_wdata #(
    localparam int unsigned PortBits  = crn_pkg::MemPortBits,
    localparam int unsigned DataBits  = crn_pkg::DataBits,
    localparam int unsigned StrbBits  = crn_pkg::StrbBits,
    localparam int unsigned XferBits  = 9,
    localparam int unsigned ShiftBits = 3
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic                            drop_i,
    output logic                            idle_o,
    input  logic                            chunk_valid_i,
    output logic                            chunk_ready_o,
    input  logic            [ PortBits-1:0] chunk_port_i,
    input  logic            [ XferBits-1:0] chunk_first_i,
    input  logic            [ShiftBits-1:0] chunk_shift_i,
    input  logic            [ XferBits-1:0] chunk_count_i,
    input  logic                            chunk_skip_i,
    input  logic                            w_valid_i,
    output logic                            w_ready_o,
    input  logic            [ DataBits-1:0] w_data_i,
    input  logic            [ StrbBits-1:0] w_strb_i,
    output logic                            wdat_valid_o,
    input  logic                            wdat_ready_i,
    output logic            [ PortBits-1:0] wdat_port_o,
    output crn_pkg::crn_w_t                 wdat_o,
    output logic                            done_o
);

  localparam int unsigned OutDepth = 2;

  typedef struct packed {
    logic skip;
    logic [PortBits-1:0] port;
    logic [DataBits-1:0] data;
    logic [StrbBits-1:0] strb;
    logic last;
  } out_t;

  // chunk being filled
  logic active_q;
  logic skip_q;
  logic [PortBits-1:0] port_q;
  logic [ShiftBits-1:0] shift_q;
  logic [XferBits-1:0] beat_left_q;
  logic [XferBits-1:0] left_q;
  logic beat_open_q;
  logic [DataBits-1:0] acc_data_q;
  logic [StrbBits-1:0] acc_strb_q;

  logic out_push_ready;
  logic out_push;
  logic w_fire;
  logic beat_done;
  logic chunk_done;
  logic [DataBits-1:0] merged_data;
  logic [StrbBits-1:0] merged_strb;
  out_t out_in;
  out_t out_head;
  logic out_valid;
  logic out_pop;
  logic [1:0] out_count;

  assign w_ready_o = active_q && out_push_ready;
  assign w_fire = w_valid_i && w_ready_o;
  assign beat_done = (beat_left_q == XferBits'(1)) || (left_q == XferBits'(1));
  assign chunk_done = w_fire && (left_q == XferBits'(1));
  assign chunk_ready_o = !active_q || chunk_done;

  // byte merge, later transfers win
  always_comb begin
    merged_strb = (beat_open_q ? acc_strb_q : '0) | w_strb_i;
    for (int unsigned b = 0; b < StrbBits; b++) begin
      merged_data[b*8+:8] = w_strb_i[b] ? w_data_i[b*8+:8] : acc_data_q[b*8+:8];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      skip_q      <= 1'b0;
      port_q      <= '0;
      shift_q     <= '0;
      beat_left_q <= '0;
      left_q      <= '0;
      beat_open_q <= 1'b0;
    end else if (clear_i) begin
      active_q    <= 1'b0;
      skip_q      <= 1'b0;
      port_q      <= '0;
      shift_q     <= '0;
      beat_left_q <= '0;
      left_q      <= '0;
      beat_open_q <= 1'b0;
    end else if (chunk_valid_i && chunk_ready_o) begin
      active_q    <= 1'b1;
      skip_q      <= chunk_skip_i;
      port_q      <= chunk_port_i;
      shift_q     <= chunk_shift_i;
      beat_left_q <= chunk_first_i;
      left_q      <= chunk_count_i;
      beat_open_q <= 1'b0;
    end else if (chunk_done) begin
      active_q    <= 1'b0;
      beat_open_q <= 1'b0;
    end else if (w_fire) begin
      left_q <= left_q - 1'b1;
      if (beat_done) begin
        beat_left_q <= XferBits'(1) << shift_q;
        beat_open_q <= 1'b0;
      end else begin
        beat_left_q <= beat_left_q - 1'b1;
        beat_open_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_fire) begin
      acc_data_q <= merged_data;
      acc_strb_q <= merged_strb;
    end
  end

  // output queue
  // A chunk of an error burst writes nothing but still leaves a marker here, so that the done
  // pulses keep chunk order. While dropping, every chunk is treated that way and the queue drains
  // without the crossbar.
  logic skip;

  assign skip = skip_q || drop_i;
  assign out_push = w_fire && (skip ? chunk_done : beat_done);
  assign out_in = '{
          skip: skip,
          port: port_q,
          data: merged_data,
          strb: skip ? '0 : merged_strb,
          last: left_q == XferBits'(1)
      };

  crn_fifo #(
      .Width($bits(out_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(out_push),
      .push_ready_o(out_push_ready),
      .push_data_i (out_in),
      .pop_valid_o (out_valid),
      .pop_ready_i (out_pop),
      .pop_data_o  (out_head),
      .count_o     (out_count)
  );

  assign wdat_valid_o = out_valid && !out_head.skip && !drop_i;
  assign out_pop = out_valid && (out_head.skip || wdat_ready_i || drop_i);
  assign idle_o = !active_q && !out_valid;
  assign wdat_port_o = out_head.port;
  assign wdat_o = '{data: out_head.data, strb: out_head.strb, last: out_head.last};
  assign done_o = out_pop && out_head.last;

  logic unused_count;
  assign unused_count = ^out_count;

`ifndef SYNTHESIS
  push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) out_push |-> out_push_ready);
  chunk_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      chunk_valid_i && chunk_ready_o |-> chunk_count_i != '0 && chunk_first_i != '0);
  skip_marker_is_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) out_valid && out_head.skip |-> out_head.last);
  wdat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i || drop_i)
      wdat_valid_o && !wdat_ready_i |=> wdat_valid_o && $stable(
      {wdat_port_o, wdat_o}
  ));
`endif

endmodule
