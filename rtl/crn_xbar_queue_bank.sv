module crn_xbar_queue_bank
  import crn_pkg::*;
#(
    parameter crn_cfg_t Cfg = CrnCfgFull,
    localparam int unsigned Reqs = Cfg.req_ports,
    localparam int unsigned Cells = Cfg.wbuf_bank_beats / Cfg.wbuf_cell_beats,
    localparam int unsigned HeldBits = $clog2(Cells + 1),
    localparam int unsigned CompleteBits = $clog2(Cfg.wbuf_bank_beats + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // beats offered by the requesters' input stages
    input  logic   [Reqs-1:0]               in_valid_i,
    input  crn_w_t [Reqs-1:0]               in_beat_i,
    output logic   [Reqs-1:0]               in_ready_o,
    input  logic   [Reqs-1:0][HeldBits-1:0] limit_i,

    // write heads
    output logic [Reqs-1:0]                   stored_o,
    output logic                              stream_room_o,
    input  logic [Reqs-1:0]                   pop_write_i,
    input  logic [Reqs-1:0][BurstLenBits-1:0] pop_len_i,

    output logic   wb_valid_o,
    output crn_w_t wb_o,
    input  logic   wb_ready_i,

    // requester clear
    input  logic [Reqs-1:0] clear_i,
    output logic [Reqs-1:0] streams_o
);

  localparam int unsigned CellBeats = Cfg.wbuf_cell_beats;
  localparam int unsigned CellBits = $clog2(Cells);
  localparam int unsigned OffsetBits = $clog2(CellBeats);
  localparam int unsigned BankAddrBits = CellBits + OffsetBits;
  localparam int unsigned BeatBits = $bits(crn_w_t);
  localparam int unsigned ReqIdxBits = (Reqs > 1) ? $clog2(Reqs) : 1;
  localparam int unsigned LeftBits = $clog2(MaxBurstBeats + 1);
  localparam int unsigned StreamDepth = 8;
  localparam int unsigned StreamCountBits = $clog2(StreamDepth + 1);
  // three entries cover the read latency at one beat a cycle
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);
  localparam logic [OffsetBits-1:0] LastOffset = OffsetBits'(CellBeats - 1);

  typedef struct packed {
    logic [ReqBits-1:0] requester;
    logic [BurstLenBits-1:0] len;
  } stream_t;

  // cells
  logic [Cells-1:0] free_q;
  logic [Cells-1:0][CellBits-1:0] link_q;
  logic [Cells-1:0][ReqBits-1:0] cell_owner_q;
  logic [Cells-1:0] clear_cells;
  logic [2**ReqBits-1:0] clear_pad;

  // owner ids above the last requester never occur; the pad keeps the select in range
  assign clear_pad = (2**ReqBits)'(clear_i);
  logic free_any;
  logic [CellBits-1:0] free_cell;

  // per requester lists
  logic [Reqs-1:0][HeldBits-1:0] held_q;
  logic [Reqs-1:0][CellBits-1:0] wr_cell_q;
  logic [Reqs-1:0][OffsetBits-1:0] wr_offset_q;
  logic [Reqs-1:0][CellBits-1:0] rd_cell_q;
  logic [Reqs-1:0][OffsetBits-1:0] rd_offset_q;
  logic [Reqs-1:0][CompleteBits-1:0] complete_q;

  // write arbitration
  logic [ReqIdxBits-1:0] wr_next_q;
  logic [Reqs-1:0] wr_eligible;
  logic wr_go;
  logic [ReqIdxBits-1:0] wr_pick;
  logic wr_new_cell;
  logic [CellBits-1:0] wr_cell;
  logic [CellBits-1:0] pick_cell;
  logic [OffsetBits-1:0] pick_offset;
  logic [HeldBits-1:0] pick_held;
  crn_w_t pick_beat;
  logic [Reqs-1:0][ReqIdxBits:0] wr_order;
  logic [Reqs-1:0] take;
  logic [Reqs-1:0] give;
  logic [Reqs-1:0] reading;

  // ram write stage
  logic ram_we_q;
  logic [BankAddrBits-1:0] ram_waddr_q;
  crn_w_t ram_wdata_q;
  logic [ReqBits-1:0] ram_wreq_q;

  // streams
  logic stream_push;
  stream_t stream_in;
  logic stream_valid;
  stream_t stream_head;
  logic stream_pop;
  logic [StreamCountBits-1:0] stream_count;
  logic active_q;
  logic [ReqBits-1:0] active_req_q;
  logic [LeftBits-1:0] active_left_q;
  logic issue;
  logic issue_last;
  logic [CellBits-1:0] rd_cell;
  logic [OffsetBits-1:0] rd_offset;
  logic rd_free;
  logic read_pending_q;
  logic read_last_q;
  crn_w_t ram_rdata;

  // output buffer
  logic out_ready;
  logic [OutCountBits-1:0] out_count;
  crn_w_t out_beat;

  // lowest free cell
  always_comb begin
    free_any  = 1'b0;
    free_cell = '0;
    for (int c = Cells - 1; c >= 0; c--) begin
      if (free_q[c]) begin
        free_any  = 1'b1;
        free_cell = CellBits'(c);
      end
    end
  end

  // A requester may write while its open cell has room, or take a new cell
  // while it holds fewer cells than its limit.
  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      wr_eligible[r] = in_valid_i[r] && !clear_i[r] &&
          ((wr_offset_q[r] != '0) || (free_any && (held_q[r] < limit_i[r])));
    end
  end

  // round robin from wr_next_q
  always_comb begin
    for (int unsigned k = 0; k < Reqs; k++) begin
      wr_order[k] = {1'b0, wr_next_q} + (ReqIdxBits + 1)'(k);
      if (wr_order[k] >= (ReqIdxBits + 1)'(Reqs)) begin
        wr_order[k] = wr_order[k] - (ReqIdxBits + 1)'(Reqs);
      end
    end
    wr_go   = 1'b0;
    wr_pick = '0;
    for (int k = Reqs - 1; k >= 0; k--) begin
      for (int unsigned r = 0; r < Reqs; r++) begin
        if (wr_eligible[r] && (wr_order[k] == (ReqIdxBits + 1)'(r))) begin
          wr_go   = 1'b1;
          wr_pick = ReqIdxBits'(r);
        end
      end
    end
  end

  // state of the requester picked for writing
  always_comb begin
    pick_cell   = '0;
    pick_offset = '0;
    pick_held   = '0;
    pick_beat   = '0;
    for (int unsigned r = 0; r < Reqs; r++) begin
      if (wr_pick == ReqIdxBits'(r)) begin
        pick_cell   = wr_cell_q[r];
        pick_offset = wr_offset_q[r];
        pick_held   = held_q[r];
        pick_beat   = in_beat_i[r];
      end
    end
  end

  assign wr_new_cell = (pick_offset == '0);
  assign wr_cell = wr_new_cell ? free_cell : pick_cell;

  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      in_ready_o[r] = wr_go && (wr_pick == ReqIdxBits'(r));
    end
  end

  // A cleared requester gives back every cell it holds, its data without a command included.
  always_comb begin
    for (int unsigned c = 0; c < Cells; c++) begin
      clear_cells[c] = !free_q[c] && clear_pad[cell_owner_q[c]];
    end
  end

  // popped writes of each requester not yet streamed
  logic [Reqs-1:0][StreamCountBits-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int unsigned r = 0; r < Reqs; r++) begin
        pending_q[r] <= pending_q[r] + StreamCountBits'(pop_write_i[r]) -
            StreamCountBits'(issue_last && (active_req_q == ReqBits'(r)));
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      streams_o[r] = (pending_q[r] != '0);
    end
  end

  // streams wait in grant order
  always_comb begin
    stream_push = 1'b0;
    stream_in   = '0;
    for (int unsigned r = 0; r < Reqs; r++) begin
      if (pop_write_i[r]) begin
        stream_push = 1'b1;
        stream_in.requester = ReqBits'(r);
        stream_in.len = pop_len_i[r];
      end
    end
  end

  crn_fifo #(
      .Width($bits(stream_t)),
      .Depth(StreamDepth)
  ) u_streams (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(stream_push),
      .push_ready_o(stream_room_o),
      .push_data_i (stream_in),
      .pop_valid_o (stream_valid),
      .pop_ready_i (stream_pop),
      .pop_data_o  (stream_head),
      .count_o     (stream_count)
  );

  // one read a cycle while the output buffer has room for it
  assign issue = active_q && ((32'(out_count) + 32'(read_pending_q)) < OutDepth);
  assign issue_last = issue && (active_left_q == LeftBits'(1));
  assign stream_pop = stream_valid && (!active_q || issue_last);
  always_comb begin
    rd_cell   = '0;
    rd_offset = '0;
    for (int unsigned r = 0; r < Reqs; r++) begin
      if (active_req_q == ReqBits'(r)) begin
        rd_cell   = rd_cell_q[r];
        rd_offset = rd_offset_q[r];
      end
    end
  end
  assign rd_free = issue && (rd_offset == LastOffset);

  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      take[r] = wr_go && wr_new_cell && (wr_pick == ReqIdxBits'(r));
      give[r] = rd_free && (active_req_q == ReqBits'(r));
      reading[r] = issue && (active_req_q == ReqBits'(r));
    end
  end

  crn_ram_1r1w #(
      .Depth(Cfg.wbuf_bank_beats),
      .Width(BeatBits)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we_q),
      .waddr_i(ram_waddr_q),
      .wdata_i(ram_wdata_q),
      .re_i   (issue),
      .raddr_i({rd_cell, rd_offset}),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      held_q <= '0;
      wr_cell_q <= '0;
      wr_offset_q <= '0;
      rd_cell_q <= '0;
      rd_offset_q <= '0;
      complete_q <= '0;
      wr_next_q <= '0;
      ram_we_q <= 1'b0;
      ram_waddr_q <= '0;
      ram_wreq_q <= '0;
      active_q <= 1'b0;
      active_req_q <= '0;
      active_left_q <= '0;
      read_pending_q <= 1'b0;
      read_last_q <= 1'b0;
    end else begin
      // write side
      for (int unsigned r = 0; r < Reqs; r++) begin
        if (wr_go && (wr_pick == ReqIdxBits'(r))) begin
          wr_cell_q[r]   <= wr_cell;
          wr_offset_q[r] <= pick_offset + 1'b1;
        end
      end
      if (wr_go) begin
        wr_next_q <= (wr_pick == ReqIdxBits'(Reqs - 1)) ? '0 : wr_pick + 1'b1;
      end
      ram_we_q <= wr_go;
      if (wr_go) begin
        ram_waddr_q <= {wr_cell, pick_offset};
        ram_wreq_q  <= wr_pick;
      end

      // cells taken and given back
      for (int unsigned c = 0; c < Cells; c++) begin
        if (wr_go && wr_new_cell && (free_cell == CellBits'(c))) begin
          free_q[c] <= 1'b0;
        end
        if ((rd_free && (rd_cell == CellBits'(c))) || clear_cells[c]) begin
          free_q[c] <= 1'b1;
        end
      end

      for (int unsigned r = 0; r < Reqs; r++) begin
        held_q[r] <= held_q[r] + HeldBits'(take[r]) - HeldBits'(give[r]);

        // a cell taken by an empty list becomes its head
        if (reading[r]) begin
          rd_offset_q[r] <= rd_offset_q[r] + 1'b1;
        end
        if (take[r] && ((held_q[r] == '0) || ((held_q[r] == HeldBits'(1)) && give[r]))) begin
          rd_cell_q[r] <= free_cell;
        end else if (give[r]) begin
          rd_cell_q[r] <= link_q[rd_cell_q[r]];
        end

        // bursts complete when their last beat is in the ram, and leave on a pop
        complete_q[r] <= complete_q[r]
            + CompleteBits'(ram_we_q && ram_wdata_q.last && (ram_wreq_q == ReqBits'(r)))
            - CompleteBits'(pop_write_i[r]);

        if (clear_i[r]) begin
          held_q[r] <= '0;
          wr_cell_q[r] <= '0;
          wr_offset_q[r] <= '0;
          rd_cell_q[r] <= '0;
          rd_offset_q[r] <= '0;
          complete_q[r] <= '0;
        end
      end

      // stream engine
      if (stream_pop) begin
        active_q <= 1'b1;
        active_req_q <= stream_head.requester;
        active_left_q <= LeftBits'(stream_head.len) + 1'b1;
      end else if (issue_last) begin
        active_q <= 1'b0;
      end else if (issue) begin
        active_left_q <= active_left_q - 1'b1;
      end
      read_pending_q <= issue;
      read_last_q <= issue_last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_owner_q <= '0;
    end else if (wr_go && wr_new_cell) begin
      cell_owner_q[free_cell] <= wr_pick;
    end
  end

  // cell links and write data need no reset
  always_ff @(posedge clk_i) begin
    if (wr_go && wr_new_cell && (pick_held != '0)) begin
      link_q[pick_cell] <= free_cell;
    end
    if (wr_go) begin
      ram_wdata_q <= pick_beat;
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      stored_o[r] = (complete_q[r] != '0);
    end
  end

  // the burst length sets the last flag
  always_comb begin
    out_beat = ram_rdata;
    out_beat.last = read_last_q;
  end

  crn_fifo #(
      .Width(BeatBits),
      .Depth(OutDepth)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(read_pending_q),
      .push_ready_o(out_ready),
      .push_data_i (out_beat),
      .pop_valid_o (wb_valid_o),
      .pop_ready_i (wb_ready_i),
      .pop_data_o  (wb_o),
      .count_o     (out_count)
  );

`ifndef SYNTHESIS
  logic [HeldBits-1:0] held_total;
  logic [HeldBits-1:0] free_total;

  always_comb begin
    held_total = '0;
    free_total = '0;
    for (int unsigned r = 0; r < Reqs; r++) held_total = held_total + held_q[r];
    for (int unsigned c = 0; c < Cells; c++) free_total = free_total + HeldBits'(free_q[c]);
  end

  initial begin
    assert (Cells > Reqs * ((MaxBurstBeats + 2 * CellBeats - 2) / CellBeats))
    else $fatal(1, "a bank must hold one open burst of every requester");
    assert (CellBeats >= 2 && (CellBeats & (CellBeats - 1)) == 0)
    else $fatal(1, "cell size must be a power of two");
  end

  cells_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(held_total) + 32'(free_total) == Cells);
  read_output_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_pending_q |-> out_ready);
  one_pop_a_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pop_write_i));
  pop_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stream_push |-> stream_room_o);
  stream_count_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(stream_count) <= StreamDepth);
  new_cell_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_go && wr_new_cell |-> free_any);
  stored_beat_last_matches_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_pending_q |->
      ram_rdata.last == read_last_q);
  wb_held_while_stalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid_o && !wb_ready_i |=>
      wb_valid_o && $stable(
      wb_o
  ));

  for (genvar r = 0; r < Reqs; r++) begin : gen_req_checks
    pop_only_stored :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_write_i[r] |-> stored_o[r]);
    clear_with_nothing_to_stream :
    assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i[r] |->
        !streams_o[r] && !pop_write_i[r] && !take[r]);
    cell_taken_within_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) take[r] |-> held_q[r] < limit_i[r]);
    empty_list_has_open_cell_closed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (held_q[r] == '0) |-> (wr_offset_q[r] == '0) && (rd_offset_q[r] == '0));
    reader_never_passes_writer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue && (active_req_q == ReqBits'(r)) |-> held_q[r] != '0);
  end
`endif

endmodule
