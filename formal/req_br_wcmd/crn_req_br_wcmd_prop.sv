module crn_req_br_wcmd_prop #(
    parameter int unsigned Ports = 2,
    parameter int unsigned IdBits = 1,
    localparam int unsigned Tags = 4,
    localparam int unsigned TagAw = 2,
    localparam int unsigned PortBits = crn_pkg::MemPortBits,
    localparam int unsigned TagBits = crn_pkg::TagBits,
    localparam int unsigned PartBits = 3
) (
    input logic clk_i,

    input logic                           chunk_new_i,
    input logic [  IdBits-1:0]            chunk_id_i,
    input logic [PortBits-1:0]            chunk_port_i,
    input logic                           chunk_page_i,
    input logic [         1:0]            chunk_beat_i,
    input logic                           chunk_long_i,
    input logic                           chunk_two_i,
    input logic                           chunk_err_i,
    input logic                           done_i,
    input logic                           gnt_i,
    input logic [   TagAw-1:0]            gnt_tag_i,
    input logic                           cmd_ready_i,
    input logic [   Ports-1:0]            bresp_i,
    input logic [   Ports-1:0][TagAw-1:0] bresp_tag_i,
    input logic                           b_ready_i
);

  import crn_pkg::*;

  function automatic crn_cfg_t harness_cfg();
    crn_cfg_t cfg;
    cfg = CrnCfgReduced;
    cfg.mem_ports = Ports;
    cfg.mem_tags = Tags;
    cfg.req_max_tags = 2;
    return cfg;
  endfunction

  localparam crn_cfg_t Cfg = harness_cfg();
  localparam int unsigned PageLsb = InterleaveBit;
  localparam int unsigned BeatLsb = $clog2(BeatBytes);

  // reset in the first cycle only
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // Chunks of AXI bursts of one or two memory bursts, each of one or two beats, on two pages and
  // four beats of a page. An AXI burst stays within one page, so its memory bursts share a port. A
  // chunk stays offered until it is taken. A burst answered by the bridge itself (SLVERR) is whole.
  logic chunk_valid_q;
  logic [IdBits-1:0] chunk_id_q;
  logic [PortBits-1:0] chunk_port_q;
  logic chunk_page_q;
  logic [1:0] chunk_beat_q;
  logic chunk_long_q;
  logic chunk_head_q;
  logic chunk_last_q;
  logic [PartBits-1:0] chunk_parts_q;
  logic chunk_err_q;
  logic burst_open_q;
  logic burst_left_q;
  logic chunk_ready;
  logic chunk_load;
  logic [LocalAddrBits-1:0] chunk_addr;

  assign chunk_load = chunk_new_i && (!chunk_valid_q || chunk_ready);
  assign chunk_addr = (LocalAddrBits'(chunk_page_q) << PageLsb) |
      (LocalAddrBits'(chunk_beat_q) << BeatLsb);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q <= 1'b0;
      chunk_id_q <= '0;
      chunk_port_q <= '0;
      chunk_page_q <= 1'b0;
      chunk_beat_q <= '0;
      chunk_long_q <= 1'b0;
      chunk_head_q <= 1'b0;
      chunk_last_q <= 1'b0;
      chunk_parts_q <= '0;
      chunk_err_q <= 1'b0;
      burst_open_q <= 1'b0;
      burst_left_q <= 1'b0;
    end else if (chunk_load) begin
      chunk_valid_q <= 1'b1;
      chunk_beat_q  <= chunk_beat_i;
      chunk_long_q  <= chunk_long_i && (chunk_beat_i != 2'd3);
      if (!burst_open_q) begin
        chunk_port_q <= (32'(chunk_port_i) < Ports) ? chunk_port_i : '0;
        chunk_page_q <= chunk_page_i;
        chunk_id_q <= chunk_id_i;
        chunk_head_q <= 1'b1;
        chunk_parts_q <= chunk_two_i && !chunk_err_i ? PartBits'(2) : PartBits'(1);
        chunk_last_q <= !chunk_two_i || chunk_err_i;
        chunk_err_q <= chunk_err_i;
        burst_open_q <= chunk_two_i && !chunk_err_i;
        burst_left_q <= chunk_two_i && !chunk_err_i;
      end else begin
        chunk_head_q <= 1'b0;
        chunk_last_q <= 1'b1;
        chunk_err_q  <= 1'b0;
        burst_open_q <= 1'b0;
        burst_left_q <= 1'b0;
      end
    end else if (chunk_ready) begin
      chunk_valid_q <= 1'b0;
    end
  end

  // data of a chunk leaves ahead of its command, a few chunks at most
  logic [1:0] done_ahead_q;
  logic done;

  assign done = done_i && (done_ahead_q != 2'd3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_ahead_q <= '0;
    end else begin
      done_ahead_q <= done_ahead_q + 2'(done) - 2'(chunk_ready);
    end
  end

  // Tags are granted while free and freed by their write response. The harness records what
  // each tag stands for from the memory chunk that asked for it.
  logic tag_req;
  logic [PortBits-1:0] tag_port;
  logic tag_gnt;
  logic [Tags-1:0] tag_busy_q;
  logic [Tags-1:0] tag_sent_q;
  logic [Tags-1:0][IdBits-1:0] tag_id_q;
  logic [Tags-1:0][PortBits-1:0] tag_port_q;
  logic [Tags-1:0] tag_page_q;
  logic [Tags-1:0][1:0] tag_first_q;
  logic [Tags-1:0][1:0] tag_final_q;
  logic req_valid_q;
  logic [IdBits-1:0] req_id_q;
  logic [PortBits-1:0] req_port_q;
  logic req_page_q;
  logic [1:0] req_first_q;
  logic [1:0] req_final_q;
  logic take_memory;
  logic [Ports-1:0] bresp;
  logic [Ports-1:0][TagBits-1:0] bresp_tag;
  logic [Tags-1:0] freed;

  assign tag_gnt = gnt_i && tag_req && !tag_busy_q[gnt_tag_i];
  assign take_memory = chunk_valid_q && chunk_ready && !chunk_err_q;

  always_comb begin
    freed = '0;
    for (int unsigned m = 0; m < Ports; m++) begin
      bresp_tag[m] = TagBits'(bresp_tag_i[m]);
      bresp[m] = bresp_i[m] && tag_sent_q[bresp_tag_i[m]] &&
          (tag_port_q[bresp_tag_i[m]] == PortBits'(m));
      for (int unsigned k = 0; k < m; k++) begin
        if (bresp[k] && (bresp_tag_i[k] == bresp_tag_i[m])) begin
          bresp[m] = 1'b0;
        end
      end
      if (bresp[m]) begin
        freed[bresp_tag_i[m]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_id_q <= '0;
      req_port_q <= '0;
      req_page_q <= 1'b0;
      req_first_q <= '0;
      req_final_q <= '0;
    end else if (take_memory) begin
      req_valid_q <= 1'b1;
      req_id_q <= chunk_id_q;
      req_port_q <= chunk_port_q;
      req_page_q <= chunk_page_q;
      req_first_q <= chunk_beat_q;
      req_final_q <= chunk_beat_q + 2'(chunk_long_q);
    end else if (tag_gnt) begin
      req_valid_q <= 1'b0;
    end
  end

  // memory commands and write responses
  logic cmd_valid;
  logic [PortBits-1:0] cmd_port;
  crn_mem_cmd_t cmd;
  logic cmd_fire;
  logic [TagAw-1:0] cmd_tag;

  assign cmd_fire = cmd_valid && cmd_ready_i;
  assign cmd_tag  = cmd.tag[TagAw-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q <= '0;
      tag_sent_q <= '0;
      tag_id_q <= '0;
      tag_port_q <= '0;
      tag_page_q <= '0;
      tag_first_q <= '0;
      tag_final_q <= '0;
    end else begin
      tag_busy_q <= tag_busy_q & ~freed;
      tag_sent_q <= tag_sent_q & ~freed;
      if (cmd_fire) begin
        tag_sent_q[cmd_tag] <= 1'b1;
      end
      if (tag_gnt) begin
        tag_busy_q[gnt_tag_i]  <= 1'b1;
        tag_id_q[gnt_tag_i]    <= req_id_q;
        tag_port_q[gnt_tag_i]  <= req_port_q;
        tag_page_q[gnt_tag_i]  <= req_page_q;
        tag_first_q[gnt_tag_i] <= req_first_q;
        tag_final_q[gnt_tag_i] <= req_final_q;
      end
    end
  end

  crn_req_br_wcmd #(
      .Cfg   (Cfg),
      .IdBits(IdBits)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (1'b0),
      .drop_i       (1'b0),
      .idle_o       (),
      .chunk_valid_i(chunk_valid_q),
      .chunk_ready_o(chunk_ready),
      .chunk_id_i   (chunk_id_q),
      .chunk_port_i (chunk_port_q),
      .chunk_addr_i (chunk_addr),
      .chunk_len_i  (BurstLenBits'(chunk_long_q)),
      .chunk_head_i (chunk_head_q),
      .chunk_last_i (chunk_last_q),
      .chunk_parts_i(chunk_parts_q),
      .chunk_err_i  (chunk_err_q ? RespSlverr : RespOkay),
      .done_i       (done),
      .tag_req_o    (tag_req),
      .tag_port_o   (tag_port),
      .tag_gnt_i    (tag_gnt),
      .tag_id_i     (TagBits'(gnt_tag_i)),
      .cmd_valid_o  (cmd_valid),
      .cmd_ready_i  (cmd_ready_i),
      .cmd_port_o   (cmd_port),
      .cmd_o        (cmd),
      .bresp_valid_i(bresp),
      .bresp_tag_i  (bresp_tag),
      .bresp_resp_i ('0),
      .b_valid_o    (),
      .b_ready_i    (b_ready_i),
      .b_id_o       (),
      .b_resp_o     ()
  );

  // A command that reaches the memory overlaps no write of its id that the memory has taken and
  // not yet acknowledged, on the same port and page.
  logic overlap_free;
  logic unused_tag_port;

  assign unused_tag_port = ^tag_port;

  always_comb begin
    overlap_free = 1'b1;
    for (int unsigned t = 0; t < Tags; t++) begin
      if (cmd_fire && tag_sent_q[t] && (TagAw'(t) != cmd_tag) &&
          (tag_id_q[t] == tag_id_q[cmd_tag]) && (tag_port_q[t] == tag_port_q[cmd_tag]) &&
          (tag_page_q[t] == tag_page_q[cmd_tag]) && (tag_first_q[t] <= tag_final_q[cmd_tag]) &&
          (tag_first_q[cmd_tag] <= tag_final_q[t])) begin
        overlap_free = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (overlap_free);
    end
  end
`else
  same_id_overlap_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overlap_free);
`endif

endmodule
