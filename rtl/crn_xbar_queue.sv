module crn_xbar_queue
  import crn_pkg::*;
#(
    parameter crn_cfg_t Cfg = CrnCfgFull,
    localparam int unsigned Reqs = Cfg.req_ports,
    localparam int unsigned Ports = Cfg.mem_ports
) (
    input logic clk_i,
    input logic rst_ni,

    // requester bursts and write data
    input  logic         [Reqs-1:0]                  voq_valid_i,
    input  logic         [Reqs-1:0][MemPortBits-1:0] voq_port_i,
    input  crn_mem_cmd_t [Reqs-1:0]                  voq_cmd_i,
    output logic         [Reqs-1:0]                  voq_ready_o,
    input  logic         [Reqs-1:0]                  wdat_valid_i,
    input  logic         [Reqs-1:0][MemPortBits-1:0] wdat_port_i,
    input  crn_w_t       [Reqs-1:0]                  wdat_i,
    output logic         [Reqs-1:0]                  wdat_ready_o,

    // heads to the memory-port schedulers
    output logic         [Ports-1:0][Reqs-1:0] head_valid_o,
    output crn_mem_cmd_t [Ports-1:0][Reqs-1:0] head_cmd_o,
    input  logic         [Ports-1:0][Reqs-1:0] pop_i,

    // write data in grant order
    output logic   [Ports-1:0] wb_valid_o,
    output crn_w_t [Ports-1:0] wb_o,
    input  logic   [Ports-1:0] wb_ready_i,

    // requester containment
    input  logic [Reqs-1:0] req_fence_i,
    input  logic [Reqs-1:0] req_clear_i,
    output logic [Reqs-1:0] req_quiet_o,

    input crn_sw_cfg_t sw_cfg_i
);

  localparam int unsigned CellBeats = Cfg.wbuf_cell_beats;
  localparam int unsigned Cells = Cfg.wbuf_bank_beats / CellBeats;
  localparam int unsigned HeldBits = $clog2(Cells + 1);
  localparam int unsigned OffsetBits = $clog2(CellBeats);
  localparam int unsigned QuotaBits = $bits(sw_cfg_i.quota[0]);
  // the cells one burst can touch, so a quota never stops a burst half stored
  localparam int unsigned MinCells = (MaxBurstBeats + 2 * CellBeats - 2) / CellBeats;
  localparam int unsigned VoqDepth = Cfg.req_max_tags;
  localparam int unsigned VoqCountBits = $clog2(VoqDepth + 1);
  localparam int unsigned InDepth = 2;
  localparam int unsigned InCountBits = $clog2(InDepth + 1);

  typedef struct packed {
    logic [MemPortBits-1:0] port;
    crn_w_t beat;
  } in_beat_t;

  // virtual output queues
  logic [Reqs-1:0][Ports-1:0] voq_push;
  logic [Reqs-1:0][Ports-1:0] voq_room;
  logic [Reqs-1:0][Ports-1:0] voq_head_valid;
  crn_mem_cmd_t [Reqs-1:0][Ports-1:0] voq_head;
  logic [Reqs-1:0][Ports-1:0] voq_pop;
  logic [Reqs-1:0][Ports-1:0][VoqCountBits-1:0] voq_count;

  // input stages
  logic [Reqs-1:0] in_valid;
  in_beat_t [Reqs-1:0] in_push_data;
  in_beat_t [Reqs-1:0] in_head;
  logic [Reqs-1:0] in_pop;
  logic [Reqs-1:0][InCountBits-1:0] in_count;

  // banks
  logic [Reqs-1:0][QuotaBits-1:0] quota_cells;
  logic [Reqs-1:0][HeldBits-1:0] limit;
  logic [Ports-1:0][Reqs-1:0] bank_in_valid;
  crn_w_t [Ports-1:0][Reqs-1:0] bank_in_beat;
  logic [Ports-1:0][Reqs-1:0] bank_in_ready;
  logic [Ports-1:0][Reqs-1:0] bank_stored;
  logic [Ports-1:0] bank_stream_room;
  logic [Ports-1:0][Reqs-1:0] bank_pop_write;
  logic [Ports-1:0][Reqs-1:0][BurstLenBits-1:0] bank_pop_len;
  logic [Ports-1:0][Reqs-1:0] bank_streams;

  // quota in whole cells, where 0 leaves only the bank's own limit
  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      quota_cells[r] = sw_cfg_i.quota[r] >> OffsetBits;
      if (sw_cfg_i.quota[r] == '0 || quota_cells[r] >= QuotaBits'(Cells)) begin
        limit[r] = HeldBits'(Cells);
      end else if (quota_cells[r] < QuotaBits'(MinCells)) begin
        limit[r] = HeldBits'(MinCells);
      end else begin
        limit[r] = HeldBits'(quota_cells[r]);
      end
    end
  end

  // an input beat leaves through the bank that took it
  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      in_pop[r] = 1'b0;
      for (int unsigned m = 0; m < Ports; m++) begin
        in_pop[r] = in_pop[r] || bank_in_ready[m][r];
      end
    end
  end

  for (genvar r = 0; r < Reqs; r++) begin : gen_req
    // burst commands, one queue per memory port
    for (genvar m = 0; m < Ports; m++) begin : gen_voq
      assign voq_push[r][m] = voq_valid_i[r] && (voq_port_i[r] == MemPortBits'(m)) &&
          !req_clear_i[r];
      assign voq_pop[r][m]  = pop_i[m][r];

      crn_fifo #(
          .Width($bits(crn_mem_cmd_t)),
          .Depth(VoqDepth)
      ) u_voq (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .clear_i     (1'b0),
          .push_valid_i(voq_push[r][m]),
          .push_ready_o(voq_room[r][m]),
          .push_data_i (voq_cmd_i[r]),
          .pop_valid_o (voq_head_valid[r][m]),
          .pop_ready_i (voq_pop[r][m]),
          .pop_data_o  (voq_head[r][m]),
          .count_o     (voq_count[r][m])
      );
    end

    // the port field is only defined while valid, so ready is masked with it
    assign voq_ready_o[r] = voq_valid_i[r] && voq_room[r][voq_port_i[r]] && !req_clear_i[r];

    // write data input stage
    assign in_push_data[r].port = wdat_port_i[r];
    assign in_push_data[r].beat = wdat_i[r];

    crn_fifo #(
        .Width($bits(in_beat_t)),
        .Depth(InDepth)
    ) u_in (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (req_clear_i[r]),
        .push_valid_i(wdat_valid_i[r]),
        .push_ready_o(wdat_ready_o[r]),
        .push_data_i (in_push_data[r]),
        .pop_valid_o (in_valid[r]),
        .pop_ready_i (in_pop[r]),
        .pop_data_o  (in_head[r]),
        .count_o     (in_count[r])
    );
  end

  for (genvar m = 0; m < Ports; m++) begin : gen_port
    for (genvar r = 0; r < Reqs; r++) begin : gen_head
      assign bank_in_valid[m][r] = in_valid[r] && (in_head[r].port == MemPortBits'(m));
      assign bank_in_beat[m][r] = in_head[r].beat;

      // a write is schedulable once all its beats are stored
      assign head_valid_o[m][r] = voq_head_valid[r][m] &&
          (!voq_head[r][m].write || (bank_stored[m][r] && bank_stream_room[m]));
      assign head_cmd_o[m][r] = voq_head[r][m];
      assign bank_pop_write[m][r] = pop_i[m][r] && voq_head[r][m].write;
      assign bank_pop_len[m][r] = voq_head[r][m].len;
    end

    crn_xbar_queue_bank #(
        .Cfg(Cfg)
    ) u_bank (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .in_valid_i   (bank_in_valid[m]),
        .in_beat_i    (bank_in_beat[m]),
        .in_ready_o   (bank_in_ready[m]),
        .limit_i      (limit),
        .stored_o     (bank_stored[m]),
        .stream_room_o(bank_stream_room[m]),
        .pop_write_i  (bank_pop_write[m]),
        .pop_len_i    (bank_pop_len[m]),
        .wb_valid_o   (wb_valid_o[m]),
        .wb_o         (wb_o[m]),
        .wb_ready_i   (wb_ready_i[m]),
        .clear_i      (req_clear_i),
        .streams_o    (bank_streams[m])
    );
  end

  // a fenced requester's bursts leave through the schedulers and are dropped by the bridges
  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      req_quiet_o[r] = 1'b1;
      for (int unsigned m = 0; m < Ports; m++) begin
        if ((voq_count[r][m] != '0) || bank_streams[m][r]) begin
          req_quiet_o[r] = 1'b0;
        end
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{sw_cfg_i, in_count, req_fence_i};

`ifndef SYNTHESIS
  for (genvar m = 0; m < Ports; m++) begin : gen_port_checks
    one_pop_per_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pop_i[m]));
    for (genvar r = 0; r < Reqs; r++) begin : gen_req_checks
      pop_only_valid_head :
      assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i[m][r] |-> head_valid_o[m][r]);
      // a write head may only be withdrawn while the bank's stream queue is full
      head_held_until_pop :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          head_valid_o[m][r] && !pop_i[m][r] |=>
          (head_valid_o[m][r] && $stable(
          head_cmd_o[m][r]
      )) || !bank_stream_room[m]);
    end
  end

  for (genvar r = 0; r < Reqs; r++) begin : gen_input_checks
    command_of_requester :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        voq_valid_i[r] |-> voq_cmd_i[r].requester == ReqBits'(r));
    voq_held_while_stalled :
    assert property (@(posedge clk_i) disable iff (!rst_ni || req_fence_i[r] || req_clear_i[r]) voq_valid_i[r] && !voq_ready_o[r] |=>
        voq_valid_i[r] && $stable(
        {voq_port_i[r], voq_cmd_i[r]}
    ));
    wdat_held_while_stalled :
    assert property (@(posedge clk_i) disable iff (!rst_ni || req_fence_i[r] || req_clear_i[r]) wdat_valid_i[r] && !wdat_ready_o[r] |=>
        wdat_valid_i[r] && $stable(
        {wdat_port_i[r], wdat_i[r]}
    ));
    input_beat_to_one_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(in_pop[r]));
  end
`endif

endmodule
