module crn_req_br_wcmd #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    parameter int unsigned Requester = 0,
    parameter int unsigned IdBits = crn_pkg::SubIdBits,
    localparam int unsigned Ports = Cfg.mem_ports,
    localparam int unsigned PortBits = crn_pkg::MemPortBits,
    localparam int unsigned LocalAddrBits = crn_pkg::LocalAddrBits,
    localparam int unsigned LenBits = crn_pkg::BurstLenBits,
    localparam int unsigned TagBits = crn_pkg::TagBits,
    localparam int unsigned PartBits = 3
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   clear_i,
    input  logic                                                   drop_i,
    output logic                                                   idle_o,
    input  logic                                                   chunk_valid_i,
    output logic                                                   chunk_ready_o,
    input  logic                  [       IdBits-1:0]              chunk_id_i,
    input  logic                  [     PortBits-1:0]              chunk_port_i,
    input  logic                  [LocalAddrBits-1:0]              chunk_addr_i,
    input  logic                  [      LenBits-1:0]              chunk_len_i,
    input  logic                                                   chunk_head_i,
    input  logic                                                   chunk_last_i,
    input  logic                  [     PartBits-1:0]              chunk_parts_i,
    input  logic                  [              1:0]              chunk_err_i,
    input  logic                                                   done_i,
    output logic                                                   tag_req_o,
    output logic                  [     PortBits-1:0]              tag_port_o,
    input  logic                                                   tag_gnt_i,
    input  logic                  [      TagBits-1:0]              tag_id_i,
    output logic                                                   cmd_valid_o,
    input  logic                                                   cmd_ready_i,
    output logic                  [     PortBits-1:0]              cmd_port_o,
    output crn_pkg::crn_mem_cmd_t                                  cmd_o,
    input  logic                  [        Ports-1:0]              bresp_valid_i,
    input  logic                  [        Ports-1:0][TagBits-1:0] bresp_tag_i,
    input  logic                  [        Ports-1:0][        1:0] bresp_resp_i,
    output logic                                                   b_valid_o,
    input  logic                                                   b_ready_i,
    output logic                  [       IdBits-1:0]              b_id_o,
    output logic                  [              1:0]              b_resp_o
);

  import crn_pkg::*;

  localparam int unsigned Tags = Cfg.mem_tags;
  localparam int unsigned TagAw = $clog2(Tags);
  localparam int unsigned Ctxs = Cfg.req_max_tags;
  localparam int unsigned CtxAw = $clog2(Ctxs);
  localparam int unsigned BeatOffBits = $clog2(BeatBytes);
  localparam int unsigned PageBeatBits = InterleaveBit - BeatOffBits;
  localparam int unsigned PageBits = LocalAddrBits - InterleaveBit;
  localparam int unsigned GrantDepth = 2;
  localparam int unsigned GrantCountBits = $clog2(GrantDepth + 1);
  localparam int unsigned DoneBits = 4;

  typedef struct packed {
    logic [IdBits-1:0] id;
    logic [PortBits-1:0] port;
    logic [LocalAddrBits-1:0] addr;
    logic [LenBits-1:0] len;
    logic [CtxAw-1:0] ctx;
  } req_t;

  typedef struct packed {
    logic [TagBits-1:0] tag;
    req_t req;
  } grant_t;

  typedef struct packed {
    logic [IdBits-1:0] id;
    logic [PortBits-1:0] port;
    logic [PageBits-1:0] page;
    logic [PageBeatBits-1:0] first;
    logic [PageBeatBits-1:0] final_beat;
    logic [CtxAw-1:0] ctx;
  } entry_t;

  typedef struct packed {
    logic [PortBits-1:0] port;
    crn_mem_cmd_t cmd;
  } cmd_t;

  // chunks whose data has left on wdat
  logic [DoneBits-1:0] done_count_q;
  logic chunk_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_count_q <= '0;
    end else if (clear_i) begin
      done_count_q <= '0;
    end else if (done_i != chunk_take) begin
      done_count_q <= done_i ? done_count_q + 1'b1 : done_count_q - 1'b1;
    end
  end

  // write contexts, one per AXI burst, kept in acceptance order
  logic [IdBits-1:0] ctx_id_q[Ctxs];
  logic [PartBits-1:0] ctx_pending_q[Ctxs];
  logic [1:0] ctx_resp_q[Ctxs];
  logic [CtxAw:0] ctx_head_q;
  logic [CtxAw:0] ctx_tail_q;
  logic [CtxAw-1:0] ctx_cur_q;
  logic ctx_full;
  logic ctx_empty;
  logic ctx_alloc;
  logic [CtxAw-1:0] chunk_ctx;

  assign ctx_empty = ctx_head_q == ctx_tail_q;
  assign ctx_full = (ctx_head_q[CtxAw] != ctx_tail_q[CtxAw]) &&
      (ctx_head_q[CtxAw-1:0] == ctx_tail_q[CtxAw-1:0]);
  assign chunk_ctx = chunk_head_i ? ctx_tail_q[CtxAw-1:0] : ctx_cur_q;

  // the newest context still waits for chunks
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (clear_i) begin
      open_q <= 1'b0;
    end else if (chunk_take) begin
      open_q <= !chunk_last_i;
    end
  end

  // tag request
  logic req_valid_q;
  req_t req_q;
  logic grant_push_ready;
  logic [GrantCountBits-1:0] grant_count;
  logic grant_room;
  logic req_free;
  logic chunk_ok;
  logic take_error;
  logic take_memory;
  logic take_drop;

  assign grant_room = (32'(grant_count) + 32'(tag_gnt_i)) < GrantDepth;
  assign req_free = !req_valid_q || tag_gnt_i;
  assign chunk_ok = chunk_valid_i && (done_count_q != '0) && (!chunk_head_i || !ctx_full);
  assign take_drop = chunk_ok && drop_i;
  assign take_error = chunk_ok && !drop_i && (chunk_err_i != RespOkay);
  assign take_memory = chunk_ok && !drop_i && (chunk_err_i == RespOkay) && req_free && grant_room;
  assign chunk_take = take_error || take_memory || take_drop;
  assign chunk_ready_o = chunk_take;
  assign ctx_alloc = chunk_take && chunk_head_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (clear_i) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (take_memory) begin
      req_valid_q <= 1'b1;
      req_q <= '{
          id: chunk_id_i,
          port: chunk_port_i,
          addr: chunk_addr_i,
          len: chunk_len_i,
          ctx: chunk_ctx
      };
    end else if (tag_gnt_i) begin
      req_valid_q <= 1'b0;
    end
  end

  assign tag_req_o  = req_valid_q;
  assign tag_port_o = req_q.port;

  // granted bursts
  grant_t grant_head;
  logic grant_valid;
  logic grant_pop;
  logic [GrantCountBits-1:0] unused_grant_count;

  crn_fifo #(
      .Width($bits(grant_t)),
      .Depth(GrantDepth)
  ) u_grant_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(tag_gnt_i),
      .push_ready_o(grant_push_ready),
      .push_data_i ({tag_id_i, req_q}),
      .pop_valid_o (grant_valid),
      .pop_ready_i (grant_pop),
      .pop_data_o  (grant_head),
      .count_o     (grant_count)
  );

  assign unused_grant_count = grant_count;

  // overlap with unacknowledged writes of the same id
  logic [Tags-1:0] entry_valid_q;
  entry_t entry_q[Tags];
  entry_t grant_entry;
  logic [Tags-1:0] conflict;
  logic hazard;
  logic cmd_push_ready;

  assign grant_entry = '{
          id: grant_head.req.id,
          port: grant_head.req.port,
          page: grant_head.req.addr[LocalAddrBits-1:InterleaveBit],
          first: grant_head.req.addr[InterleaveBit-1:BeatOffBits],
          final_beat:
          grant_head.req.addr[InterleaveBit-1:BeatOffBits]
          +
          PageBeatBits
          '(
          grant_head.req.len
          ),
          ctx: grant_head.req.ctx
      };

  always_comb begin
    for (int unsigned e = 0; e < Tags; e++) begin
      conflict[e] = entry_valid_q[e] && (entry_q[e].id == grant_entry.id) &&
          (entry_q[e].port == grant_entry.port) && (entry_q[e].page == grant_entry.page) &&
          (entry_q[e].first <= grant_entry.final_beat) &&
          (grant_entry.first <= entry_q[e].final_beat);
    end
  end

  assign hazard = |conflict;
  assign grant_pop = grant_valid && !hazard && cmd_push_ready;

  // write responses, one cycle after arrival
  logic [Ports-1:0] bresp_valid_q;
  logic [Ports-1:0][TagBits-1:0] bresp_tag_q;
  logic [Ports-1:0][1:0] bresp_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bresp_valid_q <= '0;
      bresp_tag_q   <= '0;
      bresp_resp_q  <= '0;
    end else if (clear_i) begin
      bresp_valid_q <= '0;
      bresp_tag_q   <= '0;
      bresp_resp_q  <= '0;
    end else begin
      bresp_valid_q <= bresp_valid_i;
      bresp_tag_q   <= bresp_tag_i;
      bresp_resp_q  <= bresp_resp_i;
    end
  end

  logic [Ctxs-1:0] ctx_ack;
  logic [1:0] ctx_ack_resp[Ctxs];

  always_comb begin
    for (int unsigned c = 0; c < Ctxs; c++) begin
      ctx_ack[c] = 1'b0;
      ctx_ack_resp[c] = RespOkay;
      for (int unsigned m = 0; m < Ports; m++) begin
        if (bresp_valid_q[m] && entry_q[bresp_tag_q[m][TagAw-1:0]].ctx == CtxAw'(c)) begin
          ctx_ack[c] = 1'b1;
          if (bresp_resp_q[m] > ctx_ack_resp[c]) begin
            ctx_ack_resp[c] = bresp_resp_q[m];
          end
        end
      end
    end
  end

  // table update
  // The tracker can grant a tag again in the cycle its write response is released here, so a
  // new entry wins over the release.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      for (int unsigned e = 0; e < Tags; e++) begin
        entry_q[e] <= '0;
      end
    end else if (clear_i) begin
      entry_valid_q <= '0;
      for (int unsigned e = 0; e < Tags; e++) begin
        entry_q[e] <= '0;
      end
    end else begin
      for (int unsigned m = 0; m < Ports; m++) begin
        if (bresp_valid_q[m]) begin
          entry_valid_q[bresp_tag_q[m][TagAw-1:0]] <= 1'b0;
        end
      end
      if (grant_pop) begin
        entry_valid_q[grant_head.tag[TagAw-1:0]] <= 1'b1;
        entry_q[grant_head.tag[TagAw-1:0]] <= grant_entry;
      end
    end
  end

  // context update and merged response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_head_q <= '0;
      ctx_tail_q <= '0;
      ctx_cur_q  <= '0;
      for (int unsigned c = 0; c < Ctxs; c++) begin
        ctx_id_q[c]      <= '0;
        ctx_pending_q[c] <= '0;
        ctx_resp_q[c]    <= RespOkay;
      end
    end else if (clear_i) begin
      ctx_head_q <= '0;
      ctx_tail_q <= '0;
      ctx_cur_q  <= '0;
      for (int unsigned c = 0; c < Ctxs; c++) begin
        ctx_id_q[c]      <= '0;
        ctx_pending_q[c] <= '0;
        ctx_resp_q[c]    <= RespOkay;
      end
    end else begin
      for (int unsigned c = 0; c < Ctxs; c++) begin
        if (ctx_ack[c]) begin
          ctx_pending_q[c] <= ctx_pending_q[c] - 1'b1;
          if (ctx_ack_resp[c] > ctx_resp_q[c]) begin
            ctx_resp_q[c] <= ctx_ack_resp[c];
          end
        end
      end
      if (ctx_alloc) begin
        ctx_id_q[ctx_tail_q[CtxAw-1:0]] <= chunk_id_i;
        ctx_pending_q[ctx_tail_q[CtxAw-1:0]] <= (drop_i || chunk_err_i != RespOkay) ? '0 :
            chunk_parts_i;
        ctx_resp_q[ctx_tail_q[CtxAw-1:0]] <= chunk_err_i;
        ctx_tail_q <= ctx_tail_q + 1'b1;
        ctx_cur_q <= ctx_tail_q[CtxAw-1:0];
      end
      if (b_valid_o && b_ready_i) begin
        ctx_head_q <= ctx_head_q + 1'b1;
      end
    end
  end

  // While dropping, a burst is answered once all its data has been taken, whatever the memory
  // still owes for it.
  logic head_open;

  assign head_open = open_q && (ctx_head_q[CtxAw-1:0] == ctx_cur_q);
  assign b_valid_o = !ctx_empty &&
      (drop_i ? !head_open : (ctx_pending_q[ctx_head_q[CtxAw-1:0]] == '0));
  assign idle_o = ctx_empty;
  assign b_id_o = ctx_id_q[ctx_head_q[CtxAw-1:0]];
  assign b_resp_o = ctx_resp_q[ctx_head_q[CtxAw-1:0]];

  // commands to the virtual output queue
  cmd_t cmd_in;
  cmd_t cmd_head;
  logic [1:0] unused_cmd_count;

  assign cmd_in = '{
          port: grant_head.req.port,
          cmd: '{
              write: 1'b1,
              requester: ReqBits'(Requester),
              tag: grant_head.tag,
              addr: grant_head.req.addr,
              len: grant_head.req.len
          }
      };

  crn_fifo #(
      .Width($bits(cmd_t)),
      .Depth(2)
  ) u_cmd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(grant_pop),
      .push_ready_o(cmd_push_ready),
      .push_data_i (cmd_in),
      .pop_valid_o (cmd_valid_o),
      .pop_ready_i (cmd_ready_i),
      .pop_data_o  (cmd_head),
      .count_o     (unused_cmd_count)
  );

  assign cmd_port_o = cmd_head.port;
  assign cmd_o = cmd_head.cmd;

`ifndef SYNTHESIS
  logic [Ctxs-1:0] ctx_multi_ack;
  logic [Ctxs-1:0] ctx_underflow;
  logic [Tags-1:0] release_unknown;
  logic insert_releasing;

  always_comb begin
    for (int unsigned c = 0; c < Ctxs; c++) begin
      int unsigned hits;
      hits = 0;
      for (int unsigned m = 0; m < Ports; m++) begin
        hits += 32'(bresp_valid_q[m] && entry_q[bresp_tag_q[m][TagAw-1:0]].ctx == CtxAw'(c));
      end
      ctx_multi_ack[c] = hits > 1;
      ctx_underflow[c] = ctx_ack[c] && (ctx_pending_q[c] == '0);
    end
    insert_releasing = 1'b0;
    for (int unsigned m = 0; m < Ports; m++) begin
      if (bresp_valid_q[m] && bresp_tag_q[m] == grant_head.tag) begin
        insert_releasing = 1'b1;
      end
    end
    for (int unsigned e = 0; e < Tags; e++) begin
      release_unknown[e] = 1'b0;
      for (int unsigned m = 0; m < Ports; m++) begin
        if (bresp_valid_q[m] && bresp_tag_q[m] == TagBits'(e) && !entry_valid_q[e]) begin
          release_unknown[e] = 1'b1;
        end
      end
    end
  end

  grant_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) tag_gnt_i |-> req_valid_q);
  grant_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) tag_gnt_i |-> grant_push_ready);
  request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      tag_req_o && !tag_gnt_i |=> tag_req_o && $stable(
      req_q
  ));
  done_count_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      !(done_i && !chunk_take && done_count_q == '1));
  one_response_per_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) ctx_multi_ack == '0);
  no_context_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) ctx_underflow == '0);
  response_for_known_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) release_unknown == '0);
  new_entry_is_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      grant_pop |-> !entry_valid_q[grant_head.tag[TagAw-1:0]] || insert_releasing);
  error_chunk_is_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      chunk_valid_i && chunk_err_i != RespOkay |-> chunk_head_i);
  b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i || drop_i)
      b_valid_o && !b_ready_i |=> b_valid_o && $stable(
      {b_id_o, b_resp_o}
  ));
`endif

endmodule
