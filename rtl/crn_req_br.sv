module crn_req_br #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    parameter int unsigned Requester = 0,
    parameter type sub_req_t = crn_pkg::crn_sub_req_t,
    parameter type sub_rsp_t = crn_pkg::crn_sub_rsp_t,
    localparam int unsigned Ports = Cfg.mem_ports,
    localparam int unsigned PortBits = crn_pkg::MemPortBits,
    localparam int unsigned SlotBits = crn_pkg::crn_slot_bits(Cfg),
    localparam int unsigned LenBits = crn_pkg::BurstLenBits,
    localparam int unsigned TagBits = crn_pkg::TagBits,
    localparam int unsigned DataBits = crn_pkg::DataBits
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  sub_req_t                                           sub_req_i,
    output sub_rsp_t                                           sub_rsp_o,
    output logic                                               tag_req_o,
    output logic                                               tag_write_o,
    output logic                  [PortBits-1:0]               tag_port_o,
    output logic                  [SlotBits-1:0]               tag_slot_o,
    input  logic                                               tag_gnt_i,
    input  logic                  [ TagBits-1:0]               tag_id_i,
    output logic                                               slot_wait_o,
    input  logic                  [   Ports-1:0]               rob_valid_i,
    input  logic                  [   Ports-1:0][SlotBits-1:0] rob_slot_i,
    input  logic                  [   Ports-1:0][ LenBits-1:0] rob_beat_i,
    input  logic                  [   Ports-1:0][DataBits-1:0] rob_data_i,
    input  logic                  [   Ports-1:0][         1:0] rob_resp_i,
    input  logic                  [   Ports-1:0]               bresp_valid_i,
    input  logic                  [   Ports-1:0][ TagBits-1:0] bresp_tag_i,
    input  logic                  [   Ports-1:0][         1:0] bresp_resp_i,
    output logic                                               voq_valid_o,
    output logic                  [PortBits-1:0]               voq_port_o,
    output crn_pkg::crn_mem_cmd_t                              voq_cmd_o,
    input  logic                                               voq_ready_i,
    output logic                                               wdat_valid_o,
    output logic                  [PortBits-1:0]               wdat_port_o,
    output crn_pkg::crn_w_t                                    wdat_o,
    input  logic                                               wdat_ready_i,
    input  logic                                               fence_i,
    input  logic                                               clear_i,
    output logic                                               quiet_o,
    input  crn_pkg::crn_sw_cfg_t                               sw_cfg_i
);

  import crn_pkg::*;

  localparam int unsigned IdBits = $bits(sub_req_i.ar.id);
  localparam int unsigned XferBits = 9;
  localparam int unsigned ShiftBits = 3;
  localparam int unsigned PartBits = 3;
  localparam int unsigned ReadCmdDepth = 2;
  localparam int unsigned ReadCmdCountBits = $clog2(ReadCmdDepth + 1);

  localparam int unsigned WaitBits = $bits(sw_cfg_i.mem_timeout);

  // A fenced bridge takes no new burst and stops its handshakes with the tracker and the
  // crossbar. The bursts it holds still end at the device, with SLVERR, until it has waited too
  // long for the device.
  logic block;
  logic halt;
  logic fence_q;
  logic retired_q;
  logic drained;

  assign block = fence_i || clear_i;
  assign halt  = clear_i || retired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q <= 1'b0;
    end else begin
      fence_q <= fence_i;
    end
  end

  assign quiet_o = fence_i && fence_q && (drained || retired_q);

  logic aw_valid;
  logic w_valid;
  logic ar_valid;
  logic aw_ready;
  logic w_ready;
  logic ar_ready;
  logic r_valid;
  logic r_ready;
  logic b_valid;
  logic b_ready;
  logic tag_gnt;
  logic voq_valid;
  logic voq_ready;
  logic wdat_valid;
  logic wdat_ready;
  logic tag_req;
  logic [Ports-1:0] rob_valid;
  logic [Ports-1:0] bresp_valid;

  assign aw_valid = sub_req_i.aw_valid && !block;
  assign w_valid = sub_req_i.w_valid && !halt;
  assign ar_valid = sub_req_i.ar_valid && !block;
  assign r_ready = sub_req_i.r_ready && !halt;
  assign b_ready = sub_req_i.b_ready && !halt;
  assign sub_rsp_o.aw_ready = aw_ready && !block;
  assign sub_rsp_o.w_ready = w_ready && !halt;
  assign sub_rsp_o.ar_ready = ar_ready && !block;
  assign sub_rsp_o.r_valid = r_valid && !halt;
  assign sub_rsp_o.b_valid = b_valid && !halt;
  assign tag_gnt = tag_gnt_i && !block;
  assign tag_req_o = tag_req && !block;
  assign voq_valid_o = voq_valid && !block;
  assign voq_ready = voq_ready_i && !block;
  assign wdat_valid_o = wdat_valid && !block;
  assign wdat_ready = wdat_ready_i && !block;
  assign rob_valid = rob_valid_i & {Ports{!block}};
  assign bresp_valid = bresp_valid_i & {Ports{!block}};

  typedef struct packed {
    logic [IdBits-1:0] id;
    logic [PortBits-1:0] port;
    logic [LocalAddrBits-1:0] addr;
    logic [LenBits-1:0] len;
    logic [XferBits-1:0] first;
    logic [ShiftBits-1:0] shift;
    logic [XferBits-1:0] count;
    logic head;
    logic last;
    logic [PartBits-1:0] parts;
    logic [1:0] err;
  } chunk_t;

  typedef struct packed {
    logic [PortBits-1:0] port;
    logic [XferBits-1:0] first;
    logic [ShiftBits-1:0] shift;
    logic [XferBits-1:0] count;
    logic skip;
  } wdata_chunk_t;

  typedef struct packed {
    logic [IdBits-1:0] id;
    logic [PortBits-1:0] port;
    logic [LocalAddrBits-1:0] addr;
    logic [LenBits-1:0] len;
    logic head;
    logic last;
    logic [PartBits-1:0] parts;
    logic [1:0] err;
  } wcmd_chunk_t;

  typedef struct packed {
    logic [PortBits-1:0] port;
    crn_mem_cmd_t cmd;
  } cmd_t;

  // read front end
  logic   rd_chunk_valid;
  logic   rd_chunk_ready;
  chunk_t rd_chunk;
  logic   rd_split_idle;

  crn_req_br_split #(
      .IdBits(IdBits)
  ) u_rd_split (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .ax_valid_i     (ar_valid),
      .ax_ready_o     (ar_ready),
      .ax_id_i        (sub_req_i.ar.id),
      .ax_addr_i      (sub_req_i.ar.addr),
      .ax_len_i       (sub_req_i.ar.len),
      .ax_size_i      (sub_req_i.ar.size),
      .ax_burst_i     (sub_req_i.ar.burst),
      .mem_top_pages_i(sw_cfg_i.mem_top_pages),
      .chunk_valid_o  (rd_chunk_valid),
      .chunk_ready_i  (rd_chunk_ready),
      .chunk_id_o     (rd_chunk.id),
      .chunk_port_o   (rd_chunk.port),
      .chunk_addr_o   (rd_chunk.addr),
      .chunk_len_o    (rd_chunk.len),
      .chunk_first_o  (rd_chunk.first),
      .chunk_shift_o  (rd_chunk.shift),
      .chunk_count_o  (rd_chunk.count),
      .chunk_head_o   (rd_chunk.head),
      .chunk_last_o   (rd_chunk.last),
      .chunk_parts_o  (rd_chunk.parts),
      .chunk_err_o    (rd_chunk.err),
      .idle_o         (rd_split_idle)
  );

  // read slot, then tag request
  logic slot_ready;
  logic [SlotBits-1:0] slot_free;
  logic rd_gnt;
  logic wr_gnt;
  logic rreq_valid_q;
  logic [SlotBits-1:0] rreq_slot_q;
  logic [PortBits-1:0] rreq_port_q;
  logic [LocalAddrBits-1:0] rreq_addr_q;
  logic [LenBits-1:0] rreq_len_q;
  logic [ReadCmdCountBits-1:0] rcmd_count;
  logic rcmd_room;
  logic rd_take_memory;
  logic rd_take_error;

  assign rcmd_room = (32'(rcmd_count) + 32'(rd_gnt)) < ReadCmdDepth;
  assign rd_take_error = rd_chunk_valid && ((rd_chunk.err != RespOkay) || fence_i) && slot_ready;
  assign rd_take_memory = rd_chunk_valid && (rd_chunk.err == RespOkay) && !fence_i && slot_ready &&
      (!rreq_valid_q || rd_gnt) && rcmd_room;
  assign rd_chunk_ready = rd_take_error || rd_take_memory;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rreq_valid_q <= 1'b0;
      rreq_slot_q  <= '0;
      rreq_port_q  <= '0;
      rreq_addr_q  <= '0;
      rreq_len_q   <= '0;
    end else if (clear_i) begin
      rreq_valid_q <= 1'b0;
      rreq_slot_q  <= '0;
      rreq_port_q  <= '0;
      rreq_addr_q  <= '0;
      rreq_len_q   <= '0;
    end else if (rd_take_memory) begin
      rreq_valid_q <= 1'b1;
      rreq_slot_q  <= slot_free;
      rreq_port_q  <= rd_chunk.port;
      rreq_addr_q  <= rd_chunk.addr;
      rreq_len_q   <= rd_chunk.len;
    end else if (rd_gnt) begin
      rreq_valid_q <= 1'b0;
    end
  end

  // reads held back by the reorder slots, a cycle late as the tag wait
  logic slot_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_wait_q <= 1'b0;
    end else begin
      slot_wait_q <= rd_chunk_valid && !slot_ready && !block;
    end
  end

  assign slot_wait_o = slot_wait_q;

  logic r_last;
  logic [DataBits-1:0] r_data;
  logic [1:0] r_resp;
  logic rob_idle;

  crn_req_br_rob #(
      .Cfg   (Cfg),
      .IdBits(IdBits)
  ) u_rob (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .drop_i       (fence_i),
      .idle_o       (rob_idle),
      .alloc_ready_o(slot_ready),
      .alloc_slot_o (slot_free),
      .alloc_i      (rd_chunk_ready),
      .alloc_id_i   (rd_chunk.id),
      .alloc_port_i (rd_chunk.port),
      .alloc_len_i  (rd_chunk.len),
      .alloc_first_i(rd_chunk.first),
      .alloc_shift_i(rd_chunk.shift),
      .alloc_count_i(rd_chunk.count),
      .alloc_last_i (rd_chunk.last),
      .alloc_err_i  (rd_chunk.err),
      .rob_valid_i  (rob_valid),
      .rob_slot_i   (rob_slot_i),
      .rob_beat_i   (rob_beat_i),
      .rob_data_i   (rob_data_i),
      .rob_resp_i   (rob_resp_i),
      .r_valid_o    (r_valid),
      .r_ready_i    (r_ready),
      .r_id_o       (sub_rsp_o.r.id),
      .r_data_o     (r_data),
      .r_resp_o     (r_resp),
      .r_last_o     (r_last)
  );

  assign sub_rsp_o.r.last = r_last;

  // write front end
  logic   wr_chunk_valid;
  logic   wr_chunk_ready;
  chunk_t wr_chunk;
  logic   wr_split_idle;

  crn_req_br_split #(
      .IdBits(IdBits)
  ) u_wr_split (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .ax_valid_i     (aw_valid),
      .ax_ready_o     (aw_ready),
      .ax_id_i        (sub_req_i.aw.id),
      .ax_addr_i      (sub_req_i.aw.addr),
      .ax_len_i       (sub_req_i.aw.len),
      .ax_size_i      (sub_req_i.aw.size),
      .ax_burst_i     (sub_req_i.aw.burst),
      .mem_top_pages_i(sw_cfg_i.mem_top_pages),
      .chunk_valid_o  (wr_chunk_valid),
      .chunk_ready_i  (wr_chunk_ready),
      .chunk_id_o     (wr_chunk.id),
      .chunk_port_o   (wr_chunk.port),
      .chunk_addr_o   (wr_chunk.addr),
      .chunk_len_o    (wr_chunk.len),
      .chunk_first_o  (wr_chunk.first),
      .chunk_shift_o  (wr_chunk.shift),
      .chunk_count_o  (wr_chunk.count),
      .chunk_head_o   (wr_chunk.head),
      .chunk_last_o   (wr_chunk.last),
      .chunk_parts_o  (wr_chunk.parts),
      .chunk_err_o    (wr_chunk.err),
      .idle_o         (wr_split_idle)
  );

  // every write chunk goes to the data merger and to the command side
  wdata_chunk_t wd_in;
  wdata_chunk_t wd_head;
  wcmd_chunk_t wc_in;
  wcmd_chunk_t wc_head;
  logic wd_push_ready;
  logic wc_push_ready;
  logic wd_valid;
  logic wd_ready;
  logic wc_valid;
  logic wc_ready;
  logic [1:0] wd_count;
  logic [2:0] wc_count;

  assign wr_chunk_ready = wd_push_ready && wc_push_ready;
  assign wd_in = '{
          port: wr_chunk.port,
          first: wr_chunk.first,
          shift: wr_chunk.shift,
          count: wr_chunk.count,
          skip: wr_chunk.err != RespOkay
      };
  assign wc_in = '{
          id: wr_chunk.id,
          port: wr_chunk.port,
          addr: wr_chunk.addr,
          len: wr_chunk.len,
          head: wr_chunk.head,
          last: wr_chunk.last,
          parts: wr_chunk.parts,
          err: wr_chunk.err
      };

  crn_fifo #(
      .Width($bits(wdata_chunk_t)),
      .Depth(2)
  ) u_wd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(wr_chunk_valid && wc_push_ready),
      .push_ready_o(wd_push_ready),
      .push_data_i (wd_in),
      .pop_valid_o (wd_valid),
      .pop_ready_i (wd_ready),
      .pop_data_o  (wd_head),
      .count_o     (wd_count)
  );

  crn_fifo #(
      .Width($bits(wcmd_chunk_t)),
      .Depth(4)
  ) u_wc_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(wr_chunk_valid && wd_push_ready),
      .push_ready_o(wc_push_ready),
      .push_data_i (wc_in),
      .pop_valid_o (wc_valid),
      .pop_ready_i (wc_ready),
      .pop_data_o  (wc_head),
      .count_o     (wc_count)
  );

  logic wdata_done;
  logic wdata_idle;

  crn_req_br_wdata u_wdata (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .drop_i       (fence_i),
      .idle_o       (wdata_idle),
      .chunk_valid_i(wd_valid),
      .chunk_ready_o(wd_ready),
      .chunk_port_i (wd_head.port),
      .chunk_first_i(wd_head.first),
      .chunk_shift_i(wd_head.shift),
      .chunk_count_i(wd_head.count),
      .chunk_skip_i (wd_head.skip),
      .w_valid_i    (w_valid),
      .w_ready_o    (w_ready),
      .w_data_i     (sub_req_i.w.data),
      .w_strb_i     (sub_req_i.w.strb),
      .wdat_valid_o (wdat_valid),
      .wdat_ready_i (wdat_ready),
      .wdat_port_o  (wdat_port_o),
      .wdat_o       (wdat_o),
      .done_o       (wdata_done)
  );

  logic wreq_valid;
  logic [PortBits-1:0] wreq_port;
  logic wcmd_valid;
  logic wcmd_ready;
  logic [PortBits-1:0] wcmd_port;
  crn_mem_cmd_t wcmd;
  logic wcmd_idle;
  logic [1:0] b_resp;

  crn_req_br_wcmd #(
      .Cfg      (Cfg),
      .Requester(Requester),
      .IdBits   (IdBits)
  ) u_wcmd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .drop_i       (fence_i),
      .idle_o       (wcmd_idle),
      .chunk_valid_i(wc_valid),
      .chunk_ready_o(wc_ready),
      .chunk_id_i   (wc_head.id),
      .chunk_port_i (wc_head.port),
      .chunk_addr_i (wc_head.addr),
      .chunk_len_i  (wc_head.len),
      .chunk_head_i (wc_head.head),
      .chunk_last_i (wc_head.last),
      .chunk_parts_i(wc_head.parts),
      .chunk_err_i  (wc_head.err),
      .done_i       (wdata_done),
      .tag_req_o    (wreq_valid),
      .tag_port_o   (wreq_port),
      .tag_gnt_i    (wr_gnt),
      .tag_id_i     (tag_id_i),
      .cmd_valid_o  (wcmd_valid),
      .cmd_ready_i  (wcmd_ready),
      .cmd_port_o   (wcmd_port),
      .cmd_o        (wcmd),
      .bresp_valid_i(bresp_valid),
      .bresp_tag_i  (bresp_tag_i),
      .bresp_resp_i (bresp_resp_i),
      .b_valid_o    (b_valid),
      .b_ready_i    (b_ready),
      .b_id_o       (sub_rsp_o.b.id),
      .b_resp_o     (b_resp)
  );

  // fenced responses
  // A beat or response that the device was already offered keeps its payload until it is taken,
  // as the protocol requires. Everything shown after it is SLVERR with zero data.
  logic r_keep_q;
  logic b_keep_q;
  logic r_fire;
  logic b_fire;
  logic w_fire;
  logic transfer;

  assign r_fire   = sub_rsp_o.r_valid && sub_req_i.r_ready;
  assign b_fire   = sub_rsp_o.b_valid && sub_req_i.b_ready;
  assign w_fire   = sub_rsp_o.w_ready && sub_req_i.w_valid;
  assign transfer = r_fire || b_fire || w_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_keep_q <= 1'b0;
      b_keep_q <= 1'b0;
    end else if (clear_i) begin
      r_keep_q <= 1'b0;
      b_keep_q <= 1'b0;
    end else if (!fence_i) begin
      r_keep_q <= sub_rsp_o.r_valid && !sub_req_i.r_ready;
      b_keep_q <= sub_rsp_o.b_valid && !sub_req_i.b_ready;
    end else begin
      r_keep_q <= r_keep_q && !r_fire;
      b_keep_q <= b_keep_q && !b_fire;
    end
  end

  assign sub_rsp_o.r.data = (fence_i && !r_keep_q) ? '0 : r_data;
  assign sub_rsp_o.r.resp = (fence_i && !r_keep_q) ? RespSlverr : r_resp;
  assign sub_rsp_o.b.resp = (fence_i && !b_keep_q) ? RespSlverr : b_resp;

  // wait for the fenced device, restarted by every transfer
  logic [WaitBits-1:0] wait_q;
  logic [WaitBits-1:0] wait_limit;

  assign wait_limit = sw_cfg_i.mem_timeout - 1'b1;
  assign drained = rd_split_idle && rob_idle && wr_split_idle && !wd_valid && !wc_valid &&
      wdata_idle && wcmd_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q    <= '0;
      retired_q <= 1'b0;
    end else if (clear_i || !fence_i) begin
      wait_q    <= '0;
      retired_q <= 1'b0;
    end else if (!fence_q || transfer) begin
      wait_q <= '0;
    end else if (!retired_q && !drained) begin
      wait_q <= wait_q + 1'b1;
      if (wait_q == wait_limit) begin
        retired_q <= 1'b1;
      end
    end
  end

  // tag requests, the other side goes next after a grant
  logic owner_write_q;
  logic pick_write;

  assign pick_write = owner_write_q ? (wreq_valid || !rreq_valid_q) : (wreq_valid && !rreq_valid_q);
  assign tag_req = rreq_valid_q || wreq_valid;
  assign tag_write_o = pick_write;
  assign tag_port_o = pick_write ? wreq_port : rreq_port_q;
  assign tag_slot_o = pick_write ? '0 : rreq_slot_q;
  assign rd_gnt = tag_gnt && !pick_write;
  assign wr_gnt = tag_gnt && pick_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_write_q <= 1'b0;
    end else if (clear_i) begin
      owner_write_q <= 1'b0;
    end else if (tag_gnt) begin
      owner_write_q <= !pick_write;
    end else if (tag_req) begin
      owner_write_q <= pick_write;
    end
  end

  // granted reads
  cmd_t rcmd_in;
  cmd_t rcmd_head;
  logic rcmd_valid;
  logic rcmd_ready;
  logic rcmd_push_ready;

  assign rcmd_in = '{
          port: rreq_port_q,
          cmd: '{
              write: 1'b0,
              requester: ReqBits'(Requester),
              tag: tag_id_i,
              addr: rreq_addr_q,
              len: rreq_len_q
          }
      };

  crn_fifo #(
      .Width($bits(cmd_t)),
      .Depth(ReadCmdDepth)
  ) u_rcmd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(rd_gnt),
      .push_ready_o(rcmd_push_ready),
      .push_data_i (rcmd_in),
      .pop_valid_o (rcmd_valid),
      .pop_ready_i (rcmd_ready),
      .pop_data_o  (rcmd_head),
      .count_o     (rcmd_count)
  );

  // virtual output queue, reads and writes alternate
  logic voq_lock_q;
  logic voq_lock_write_q;
  logic voq_prefer_write_q;
  logic voq_write;

  assign voq_write = voq_lock_q ? voq_lock_write_q :
      (wcmd_valid && (!rcmd_valid || voq_prefer_write_q));
  assign voq_valid = voq_write ? wcmd_valid : rcmd_valid;
  assign voq_port_o = voq_write ? wcmd_port : rcmd_head.port;
  assign voq_cmd_o = voq_write ? wcmd : rcmd_head.cmd;
  assign wcmd_ready = voq_write && voq_ready;
  assign rcmd_ready = !voq_write && voq_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      voq_lock_q         <= 1'b0;
      voq_lock_write_q   <= 1'b0;
      voq_prefer_write_q <= 1'b0;
    end else if (clear_i) begin
      voq_lock_q         <= 1'b0;
      voq_lock_write_q   <= 1'b0;
      voq_prefer_write_q <= 1'b0;
    end else begin
      voq_lock_q       <= voq_valid && !voq_ready;
      voq_lock_write_q <= voq_write;
      if (voq_valid && voq_ready) begin
        voq_prefer_write_q <= !voq_write;
      end
    end
  end

  // inputs the bridge does not use
  logic unused_inputs;
  assign unused_inputs = ^{
          sub_req_i.aw.lock,
          sub_req_i.aw.cache,
          sub_req_i.aw.prot,
          sub_req_i.aw.qos,
          sub_req_i.ar.lock,
          sub_req_i.ar.cache,
          sub_req_i.ar.prot,
          sub_req_i.ar.qos,
          sub_req_i.w.last,
          sw_cfg_i.weight,
          sw_cfg_i.quota,
          sw_cfg_i.mod_timeout,
          sw_cfg_i.bucket_interval,
          sw_cfg_i.bucket_depth,
          sw_cfg_i.quantum,
          sw_cfg_i.contain_reset_cycles,
          rd_chunk.head,
          rd_chunk.parts,
          wd_count,
          wc_count
      };

`ifndef SYNTHESIS
  tag_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || block)
      tag_req_o && !tag_gnt_i |=> tag_req_o && $stable(
      {tag_write_o, tag_port_o, tag_slot_o}
  ));
  tag_turns_alternate :
  assert property (@(posedge clk_i) disable iff (!rst_ni || block)
      tag_gnt_i && rreq_valid_q && wreq_valid |=> tag_req_o && tag_write_o != $past(
      tag_write_o
  ));
  voq_turns_alternate :
  assert property (@(posedge clk_i) disable iff (!rst_ni || block)
      voq_valid_o && voq_ready_i && rcmd_valid && wcmd_valid |=> !rcmd_valid || !wcmd_valid ||
      voq_write != $past(
      voq_write
  ));
  grant_only_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni || block) tag_gnt_i |-> tag_req_o);
  read_grant_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || block) rd_gnt |-> rcmd_push_ready);
  voq_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || block)
      voq_valid_o && !voq_ready_i |=> voq_valid_o && $stable(
      {voq_port_o, voq_cmd_o}
  ));
  voq_within_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni || block)
      voq_valid_o |-> 32'(voq_cmd_o.addr[InterleaveBit-1:6]) + 32'(voq_cmd_o.len) < 64);
  voq_beat_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || block)
      voq_valid_o |-> voq_cmd_o.addr[5:0] == '0);
  ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !sub_rsp_o.aw_ready && !sub_rsp_o.ar_ready &&
      !sub_rsp_o.w_ready && !sub_rsp_o.b_valid && !sub_rsp_o.r_valid);
  mem_side_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !tag_req_o && !voq_valid_o && !wdat_valid_o);
  fenced_takes_no_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block |->
      !sub_rsp_o.aw_ready && !sub_rsp_o.ar_ready && !tag_req_o && !voq_valid_o && !wdat_valid_o);
  ports_quiet_while_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |->
      !sub_rsp_o.w_ready && !sub_rsp_o.b_valid && !sub_rsp_o.r_valid);
  nothing_after_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_o |->
      !sub_rsp_o.w_ready && !sub_rsp_o.b_valid && !sub_rsp_o.r_valid);
  quiet_until_clear_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_o |=> quiet_o || !fence_i);
  r_offer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sub_rsp_o.r_valid && !sub_req_i.r_ready |=> halt || (sub_rsp_o.r_valid && $stable(
      sub_rsp_o.r
  )));
  b_offer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sub_rsp_o.b_valid && !sub_req_i.b_ready |=> halt || (sub_rsp_o.b_valid && $stable(
      sub_rsp_o.b
  )));
  // the first cycle after a clear behaves as the first cycle after reset
  ready_low_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      clear_i
  ) |-> !sub_rsp_o.aw_ready && !sub_rsp_o.ar_ready);
  clear_only_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> fence_i);
  fence_ends_with_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(fence_i) |-> $past(clear_i));
`endif

endmodule
