module crn_regs
  import crn_pkg::*;
#(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    parameter type lite_req_t = crn_pkg::crn_lite_req_t,
    parameter type lite_rsp_t = crn_pkg::crn_lite_rsp_t,
    localparam int unsigned Acq = Cfg.acq_ports,
    localparam int unsigned ModPortBits = crn_pkg::StreamBits,
    localparam int unsigned IrqBits = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // protection bits are not checked, and addresses are taken by word
    // verilator lint_off UNUSEDSIGNAL
    input  lite_req_t               reg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output lite_rsp_t               reg_rsp_o,
    output logic      [IrqBits-1:0] irq_o,

    output logic            [Acq-1:0] commit_o,
    output crn_circ_entry_t [Acq-1:0] commit_entry_o,
    input  logic            [Acq-1:0] commit_busy_i,
    input  logic            [Acq-1:0] commit_done_i,
    input  crn_reject_e     [Acq-1:0] commit_reject_i,

    output logic [Acq-1:0] arm_o,
    output logic [Acq-1:0] stop_o,
    output logic [Acq-1:0] flush_o,
    input logic [Acq-1:0][1:0] reg_return_i,

    input crn_stream_state_e [Acq-1:0]              state_i,
    input crn_trig_rec_t     [Acq-1:0]              trig_rec_i,
    input logic              [Acq-1:0][SeqBits-1:0] accepted_seq_i,
    input logic              [Acq-1:0][       31:0] stat_discard_i,
    // only the enable and the rings of the entry are shown
    // verilator lint_off UNUSEDSIGNAL
    input crn_circ_entry_t   [Acq-1:0]              entry_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic              [Acq-1:0]              entry_pending_i,
    input logic              [Acq-1:0]              entry_apply_i,

    input logic [Acq-1:0] stop_done_i,
    input logic [Acq-1:0] flush_done_i,
    input logic [Acq-1:0] done_error_i,

    output logic         host_req_valid_o,
    output crn_ctl_msg_t host_req_msg_o,
    input  logic         host_req_ready_i,

    input logic         host_rsp_valid_i,
    input crn_ctl_msg_t host_rsp_msg_i,

    input  logic         host_event_valid_i,
    input  crn_ctl_msg_t host_event_msg_i,
    output logic         host_event_ready_o,

    output logic                   mod_open_o,
    output logic [ModPortBits-1:0] mod_port_o,
    input  logic [ ModTagBits-1:0] mod_tag_i,
    input  logic                   mod_ready_i,
    output logic                   mod_close_o,
    output logic [ ModTagBits-1:0] mod_close_tag_o,
    input  logic                   mod_timeout_i,
    input  logic [ ModTagBits-1:0] mod_timeout_tag_i,

    output logic     err_valid_o,
    output crn_err_t err_o,

    input  logic                      errlog_valid_i,
    input  logic [2*LiteDataBits-1:0] errlog_i,
    output logic                      errlog_pop_o,
    input  logic                      err_irq_i,

    output crn_sw_cfg_t sw_cfg_o,
    output logic [ContainPorts-1:0] port_enable_o,

    output crn_stat_snap_t                    stats_snap_o,
    output logic           [StatWordBits-1:0] stats_rd_word_o,
    input  logic           [LiteDataBits-1:0] stats_rd_data_i,
    input  logic                              stats_rd_hit_i,
    input  logic                              stats_rd_ready_i,
    output logic           [StatWordBits-1:0] stats_wr_word_o,
    input  logic                              stats_wr_hit_i,

    input  logic [Acq-1:0] fence_i,
    output logic [Acq-1:0] quiet_o
);

  localparam int unsigned WordBits = LiteDataBits;
  localparam int unsigned StrobeBits = WordBits / 8;
  localparam int unsigned OffsetBits = 8;
  localparam int unsigned SwitchOffsetBits = 12;
  localparam int unsigned StreamIndexBits = (Acq > 1) ? $clog2(Acq) : 1;
  localparam int unsigned ModTags = Cfg.mod_tags;
  localparam int unsigned OrderDepth = 2 * ModTags;
  localparam int unsigned SlotBits = $clog2(OrderDepth);
  localparam int unsigned Modules = 2 ** ModPortBits;
  localparam int unsigned EventCountBits = $clog2(Cfg.event_fifo_depth + 1);
  localparam int unsigned ErrlogCountBits = $clog2(Cfg.errlog_depth + 1);
  localparam int unsigned MsgWidth = $bits(crn_ctl_msg_t);
  localparam int unsigned NoData = 1;
  localparam int unsigned StreamDoneStop = 0;
  localparam int unsigned StreamDoneFlush = 8;
  localparam int unsigned StreamDoneError = 16;
  localparam int unsigned IrqError = 0;
  localparam int unsigned IrqStreamDone = 1;
  localparam int unsigned IrqEvent = 2;

  // switch register offsets
  localparam logic [SwitchOffsetBits-1:0] OffId = 12'h000;
  localparam logic [SwitchOffsetBits-1:0] OffVersion = 12'h004;
  localparam logic [SwitchOffsetBits-1:0] OffPorts = 12'h008;
  localparam logic [SwitchOffsetBits-1:0] OffMemTop = 12'h010;
  localparam logic [SwitchOffsetBits-1:0] OffWeights = 12'h018;
  localparam logic [SwitchOffsetBits-1:0] OffQuota = 12'h01c;
  localparam logic [SwitchOffsetBits-1:0] OffMemTimeout = 12'h020;
  localparam logic [SwitchOffsetBits-1:0] OffModTimeout = 12'h024;
  localparam logic [SwitchOffsetBits-1:0] OffBucket = 12'h028;
  localparam logic [SwitchOffsetBits-1:0] OffIrqStatus = 12'h040;
  localparam logic [SwitchOffsetBits-1:0] OffIrqEnable = 12'h044;
  localparam logic [SwitchOffsetBits-1:0] OffErrlogCount = 12'h050;
  localparam logic [SwitchOffsetBits-1:0] OffErrlogEntry = 12'h054;
  localparam logic [SwitchOffsetBits-1:0] OffErrlogTime = 12'h058;
  localparam logic [SwitchOffsetBits-1:0] OffEventCount = 12'h060;
  localparam logic [SwitchOffsetBits-1:0] OffEventLo = 12'h064;
  localparam logic [SwitchOffsetBits-1:0] OffEventHi = 12'h068;
  localparam logic [SwitchOffsetBits-1:0] OffStreamDone = 12'h070;

  // fixed values and reset values
  localparam logic [WordBits-1:0] IdValue = 32'h4352_4e53;
  localparam logic [WordBits-1:0] VersionValue = 32'h0001_0001;
  localparam logic [WordBits-1:0] PortsValue = {
    16'h0, 4'(Cfg.req_ports), 4'(Cfg.pe_ports), 4'(Cfg.mem_ports), 4'(Cfg.acq_ports)
  };
  localparam int unsigned MemTopBits = $bits(sw_cfg_o.mem_top_pages);
  localparam int unsigned WeightBits = $bits(sw_cfg_o.weight[0]);
  localparam int unsigned QuotaBits = $bits(sw_cfg_o.quota[0]);
  localparam int unsigned TimeoutBits = $bits(sw_cfg_o.mem_timeout);
  localparam int unsigned IntervalBits = $bits(sw_cfg_o.bucket_interval[0]);
  localparam int unsigned DepthBits = $bits(sw_cfg_o.bucket_depth[0]);
  localparam int unsigned BucketBits = IntervalBits + DepthBits;
  localparam logic [MemTopBits-1:0] MemTopReset = 29'h1000_0000;
  localparam logic [3*WeightBits-1:0] WeightsReset = 24'h01_02_04;
  localparam logic [3*QuotaBits-1:0] QuotaReset = 30'h0802_0100;
  localparam logic [TimeoutBits-1:0] MemTimeoutReset = 20'h0_4000;
  localparam logic [TimeoutBits-1:0] ModTimeoutReset = 20'h0_1000;
  localparam logic [BucketBits-1:0] BucketReset = 12'h414;
  localparam int unsigned AcqBuckets = BucketSources - 1;

  typedef enum logic [2:0] {
    RegionSwitch,
    RegionStream,
    RegionWindow,
    RegionStats,
    RegionNone
  } region_e;

  function automatic region_e region_of(logic [LiteAddrBits-1:8] addr);
    if (addr[LiteAddrBits-1:12] == '0) begin
      region_of = RegionSwitch;
    end else if (addr[LiteAddrBits-1:12] == 20'h1 && 32'(addr[11:8]) < Acq) begin
      region_of = RegionStream;
    end else if (addr[LiteAddrBits-1:16] == 16'h1 && 32'(addr[15:12]) < Acq) begin
      region_of = RegionWindow;
    end else if (addr[LiteAddrBits-1:12] == 20'h2) begin
      region_of = RegionStats;
    end else begin
      region_of = RegionNone;
    end
  endfunction

  function automatic logic [WordBits-1:0] merge(logic [WordBits-1:0] old, logic [WordBits-1:0] data,
                                                logic [WordBits-1:0] mask);
    merge = (old & ~mask) | (data & mask);
  endfunction

  // channel holding registers
  logic aw_ready_q;
  logic w_ready_q;
  logic ar_ready_q;
  logic aw_held_q;
  logic w_held_q;
  logic ar_held_q;
  logic aw_take;
  logic w_take;
  logic ar_take;
  logic [LiteAddrBits-1:2] aw_addr_q;
  logic [LiteAddrBits-1:2] ar_addr_q;
  logic [WordBits-1:0] w_data_q;
  logic [StrobeBits-1:0] w_strb_q;
  logic [WordBits-1:0] w_mask;

  // access sequencing
  logic prefer_write_q;
  logic read_go;
  logic write_go;
  logic read_start;
  logic write_start;
  region_e read_region;
  region_e write_region;
  region_e ar_region_q;
  region_e aw_region_q;
  logic [StreamIndexBits-1:0] read_stream;
  logic [StreamIndexBits-1:0] write_stream;
  logic [SwitchOffsetBits-1:0] read_offset;
  logic [SwitchOffsetBits-1:0] write_offset;
  logic [WordBits-1:0] read_data;
  logic read_hit;
  logic write_hit;
  logic switch_read_hit;
  logic [WordBits-1:0] switch_read_data;
  logic switch_write_hit;
  logic switch_write;

  // module window access
  logic [Modules-1:0] fence;
  logic [ModPortBits-1:0] read_port;
  logic [ModPortBits-1:0] write_port;
  logic read_window;
  logic write_window;
  logic ar_fenced_q;
  logic aw_fenced_q;
  logic read_fenced;
  logic write_fenced;
  logic mod_room;
  logic mod_queue_room;
  logic read_send;
  logic write_send;
  logic mod_open;
  logic read_turn;
  logic write_turn;
  logic read_ready;
  logic [Acq-1:0] mod_quiet;
  logic [ModTags-1:0] mod_end;
  logic [ModTags-1:0] mod_end_write;
  logic [ModTags-1:0][SlotBits-1:0] mod_end_slot;
  logic [ModTags-1:0][1:0] mod_end_resp;
  logic [ModTags-1:0][WordBits-1:0] mod_end_data;
  logic [ModTags-1:0][NoData-1:0] mod_end_no_data;

  // response order
  logic r_room;
  logic b_room;
  logic [SlotBits-1:0] r_slot;
  logic [SlotBits-1:0] b_slot;
  logic r_valid;
  logic [1:0] r_resp;
  logic [WordBits-1:0] r_data;
  logic b_valid;
  logic [1:0] b_resp;
  logic [NoData-1:0] b_unused;

  // switch registers
  logic [MemTopBits-1:0] mem_top_q;
  logic [3*WeightBits-1:0] weights_q;
  logic [3*QuotaBits-1:0] quota_q;
  logic [TimeoutBits-1:0] mem_timeout_q;
  logic [TimeoutBits-1:0] mod_timeout_q;
  logic [BucketBits-1:0] bucket_q;
  logic [AcqBuckets-1:0][BucketBits-1:0] bucket_acq;
  logic [$bits(sw_cfg_o.quantum)-1:0] quantum;
  logic [$bits(sw_cfg_o.contain_reset_cycles)-1:0] contain_reset;
  logic ports_rd_hit;
  logic [WordBits-1:0] ports_rd_data;
  logic ports_wr_hit;
  logic ar_waited_q;
  logic irq_error_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic [IrqBits-1:0] irq_status;
  logic [IrqBits-1:0] irq_q;
  logic [WordBits-1:0] stream_done_q;
  logic [WordBits-1:0] stream_done_set;
  logic [ErrlogCountBits-1:0] errlog_count_q;
  logic errlog_pop;

  // host events
  logic event_valid;
  logic event_pop;
  logic [MsgBits-1:0] event_head;
  logic [EventCountBits-1:0] event_count;

  // per stream
  logic [Acq-1:0] stream_write;
  logic [Acq-1:0][WordBits-1:0] stream_read_data;
  logic [Acq-1:0] stream_read_hit;
  logic [Acq-1:0] stream_write_hit;

  // channel capture, with registered readies so that nothing is ready during reset
  assign aw_take = reg_req_i.aw_valid && aw_ready_q;
  assign w_take  = reg_req_i.w_valid && w_ready_q;
  assign ar_take = reg_req_i.ar_valid && ar_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      w_held_q <= 1'b0;
      ar_held_q <= 1'b0;
      aw_ready_q <= 1'b0;
      w_ready_q <= 1'b0;
      ar_ready_q <= 1'b0;
      aw_addr_q <= '0;
      ar_addr_q <= '0;
      aw_region_q <= RegionSwitch;
      ar_region_q <= RegionSwitch;
      w_data_q <= '0;
      w_strb_q <= '0;
    end else begin
      aw_held_q  <= (aw_held_q || aw_take) && !write_start;
      w_held_q   <= (w_held_q || w_take) && !write_start;
      ar_held_q  <= (ar_held_q || ar_take) && !read_start;
      aw_ready_q <= !((aw_held_q || aw_take) && !write_start);
      w_ready_q  <= !((w_held_q || w_take) && !write_start);
      ar_ready_q <= !((ar_held_q || ar_take) && !read_start);
      // the region is decoded as the address is taken, out of the start paths
      if (aw_take) begin
        aw_addr_q   <= reg_req_i.aw_addr[LiteAddrBits-1:2];
        aw_region_q <= region_of(reg_req_i.aw_addr[LiteAddrBits-1:8]);
      end
      if (w_take) begin
        w_data_q <= reg_req_i.w_data;
        w_strb_q <= reg_req_i.w_strb;
      end
      if (ar_take) begin
        ar_addr_q   <= reg_req_i.ar_addr[LiteAddrBits-1:2];
        ar_region_q <= region_of(reg_req_i.ar_addr[LiteAddrBits-1:8]);
      end
    end
  end

  for (genvar b = 0; b < StrobeBits; b++) begin : gen_mask
    assign w_mask[8*b+:8] = {8{w_strb_q[b]}};
  end

  // one start a cycle, reads and writes take turns
  // a statistics read waits a cycle for the registered copy of its word
  // a module access waits for a tag and request queue room unless its module is fenced
  assign fence = Modules'(fence_i);
  assign read_port = ar_addr_q[12+:ModPortBits];
  assign write_port = aw_addr_q[12+:ModPortBits];
  assign read_window = (read_region == RegionWindow);
  assign write_window = (write_region == RegionWindow) && write_hit;
  assign mod_room = mod_ready_i && mod_queue_room;
  assign read_fenced = fence[read_port] || ar_fenced_q;
  assign write_fenced = fence[write_port] || aw_fenced_q;
  assign read_go = read_ready && (!read_window || read_fenced || mod_room);
  assign write_go = aw_held_q && w_held_q && b_room && (!write_window || write_fenced || mod_room);
  assign read_start = read_go && (!write_go || !prefer_write_q);
  assign write_start = write_go && (!read_go || prefer_write_q);
  assign read_send = read_start && read_window && !read_fenced;
  assign write_send = write_start && write_window && !write_fenced;
  assign mod_open = read_send || write_send;

  // A held window access that saw its module fenced ends with SLVERR when it starts, even once
  // the module is up again, so that the module's quiet never waits for room on the channel.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_fenced_q <= 1'b0;
      aw_fenced_q <= 1'b0;
    end else begin
      ar_fenced_q <= ar_held_q && !read_start && read_window && read_fenced;
      aw_fenced_q <= aw_held_q && w_held_q && !write_start && write_window && write_fenced;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_write_q <= 1'b0;
    end else if (read_start) begin
      prefer_write_q <= 1'b1;
    end else if (write_start) begin
      prefer_write_q <= 1'b0;
    end
  end

  assign read_region  = ar_region_q;
  assign write_region = aw_region_q;
  assign read_stream  = ar_addr_q[8+:StreamIndexBits];
  assign write_stream = aw_addr_q[8+:StreamIndexBits];
  assign read_offset  = {ar_addr_q[SwitchOffsetBits-1:2], 2'b00};
  assign write_offset = {aw_addr_q[SwitchOffsetBits-1:2], 2'b00};

  // switch register reads
  always_comb begin
    switch_read_hit  = 1'b1;
    switch_read_data = '0;
    case (read_offset)
      OffId: switch_read_data = IdValue;
      OffVersion: switch_read_data = VersionValue;
      OffPorts: switch_read_data = PortsValue;
      OffMemTop: switch_read_data = WordBits'(mem_top_q);
      OffWeights: switch_read_data = WordBits'(weights_q);
      OffQuota: switch_read_data = WordBits'(quota_q);
      OffMemTimeout: switch_read_data = WordBits'(mem_timeout_q);
      OffModTimeout: switch_read_data = WordBits'(mod_timeout_q);
      OffBucket: switch_read_data = WordBits'(bucket_q);
      OffIrqStatus: switch_read_data = WordBits'(irq_status);
      OffIrqEnable: switch_read_data = WordBits'(irq_enable_q);
      OffErrlogCount: switch_read_data = WordBits'(errlog_count_q);
      OffErrlogEntry: switch_read_data = errlog_valid_i ? errlog_i[WordBits-1:0] : '0;
      OffErrlogTime: switch_read_data = errlog_valid_i ? errlog_i[2*WordBits-1:WordBits] : '0;
      OffEventCount: switch_read_data = WordBits'(event_count);
      OffEventLo: switch_read_data = event_valid ? event_head[WordBits-1:0] : '0;
      OffEventHi: switch_read_data = event_valid ? event_head[2*WordBits-1:WordBits] : '0;
      OffStreamDone: switch_read_data = stream_done_q;
      default: begin
        switch_read_hit  = ports_rd_hit;
        switch_read_data = ports_rd_data;
      end
    endcase
  end

  always_comb begin
    case (write_offset)
      OffId, OffVersion, OffPorts, OffMemTop, OffWeights, OffQuota, OffMemTimeout, OffModTimeout,
          OffBucket, OffIrqStatus, OffIrqEnable, OffErrlogCount, OffErrlogEntry, OffErrlogTime,
          OffEventCount, OffEventLo, OffEventHi, OffStreamDone:
      switch_write_hit = 1'b1;
      default: switch_write_hit = ports_wr_hit;
    endcase
  end

  always_comb begin
    read_hit  = 1'b0;
    read_data = '0;
    case (read_region)
      RegionSwitch: begin
        read_hit  = switch_read_hit;
        read_data = switch_read_data;
      end
      RegionStream: begin
        read_hit  = stream_read_hit[read_stream];
        read_data = stream_read_data[read_stream];
      end
      RegionStats: begin
        read_hit  = stats_rd_hit_i;
        read_data = stats_rd_data_i;
      end
      default: ;
    endcase
  end

  always_comb begin
    case (write_region)
      RegionSwitch: write_hit = switch_write_hit;
      RegionStream: write_hit = stream_write_hit[write_stream];
      RegionWindow: write_hit = (w_strb_q == '1);
      RegionStats: write_hit = stats_wr_hit_i;
      default: write_hit = 1'b0;
    endcase
  end

  assign switch_write = write_start && (write_region == RegionSwitch);

  // reads that remove the head entry
  assign errlog_pop = read_start && (read_region == RegionSwitch) &&
      (read_offset == OffErrlogTime) && errlog_valid_i;
  assign event_pop = read_start && (read_region == RegionSwitch) && (read_offset == OffEventHi) &&
      event_valid;
  assign errlog_pop_o = errlog_pop;

  // module window access, with the open and its port written out flat to keep the paths from
  // fence_i and mod_ready_i short. The turn is the read's when it can go while a tag is free.
  assign read_turn = ar_held_q && r_room && (!prefer_write_q || !(aw_held_q && w_held_q && b_room));
  assign write_turn = aw_held_q && w_held_q && b_room && (prefer_write_q || !read_ready);
  assign read_ready = ar_held_q && r_room &&
      ((read_region != RegionStats) || (ar_waited_q && stats_rd_ready_i));
  assign mod_open_o = mod_room && ((read_window && read_turn && !read_fenced) ||
                                   (write_window && write_turn && !write_fenced));
  assign mod_port_o = (read_window && read_turn) ? read_port : write_port;

  crn_regs_mod #(
      .Cfg     (Cfg),
      .SlotBits(SlotBits)
  ) u_mod (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .open_i           (mod_open),
      .open_tag_i       (mod_tag_i),
      .open_write_i     (write_send),
      .open_port_i      (mod_port_o),
      .open_index_i     (read_send ? ar_addr_q[2+:ModRegIndexBits] : aw_addr_q[2+:ModRegIndexBits]),
      .open_data_i      (w_data_q),
      .open_slot_i      (read_send ? r_slot : b_slot),
      .room_o           (mod_queue_room),
      .host_req_valid_o (host_req_valid_o),
      .host_req_msg_o   (host_req_msg_o),
      .host_req_ready_i (host_req_ready_i),
      .host_rsp_valid_i (host_rsp_valid_i),
      .host_rsp_msg_i   (host_rsp_msg_i),
      .mod_close_o      (mod_close_o),
      .mod_close_tag_o  (mod_close_tag_o),
      .mod_timeout_i    (mod_timeout_i),
      .mod_timeout_tag_i(mod_timeout_tag_i),
      .fence_i          (fence_i),
      .quiet_o          (mod_quiet),
      .end_o            (mod_end),
      .end_write_o      (mod_end_write),
      .end_slot_o       (mod_end_slot),
      .end_resp_o       (mod_end_resp),
      .end_data_o       (mod_end_data),
      .err_valid_o      (err_valid_o),
      .err_o            (err_o)
  );

  assign quiet_o = mod_quiet;

  // responses in the order of the starts of each channel
  crn_regs_order #(
      .Depth   (OrderDepth),
      .DataBits(WordBits),
      .Tags    (ModTags)
  ) u_read_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (read_start),
      .push_done_i(!read_send),
      .push_resp_i(read_hit ? RespOkay : RespSlverr),
      .push_data_i(read_data),
      .push_slot_o(r_slot),
      .room_o     (r_room),
      .end_i      (mod_end & ~mod_end_write),
      .end_slot_i (mod_end_slot),
      .end_resp_i (mod_end_resp),
      .end_data_i (mod_end_data),
      .valid_o    (r_valid),
      .resp_o     (r_resp),
      .data_o     (r_data),
      .ready_i    (reg_req_i.r_ready)
  );

  assign mod_end_no_data = '0;

  crn_regs_order #(
      .Depth   (OrderDepth),
      .DataBits(NoData),
      .Tags    (ModTags)
  ) u_write_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (write_start),
      .push_done_i(!write_send),
      .push_resp_i((write_hit && write_region != RegionWindow) ? RespOkay : RespSlverr),
      .push_data_i(NoData'(0)),
      .push_slot_o(b_slot),
      .room_o     (b_room),
      .end_i      (mod_end & mod_end_write),
      .end_slot_i (mod_end_slot),
      .end_resp_i (mod_end_resp),
      .end_data_i (mod_end_no_data),
      .valid_o    (b_valid),
      .resp_o     (b_resp),
      .data_o     (b_unused),
      .ready_i    (reg_req_i.b_ready)
  );

  // switch register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_top_q     <= MemTopReset;
      weights_q     <= WeightsReset;
      quota_q       <= QuotaReset;
      mem_timeout_q <= MemTimeoutReset;
      mod_timeout_q <= ModTimeoutReset;
      bucket_q      <= BucketReset;
      irq_enable_q  <= '0;
    end else if (switch_write) begin
      case (write_offset)
        OffMemTop: mem_top_q <= MemTopBits'(merge(WordBits'(mem_top_q), w_data_q, w_mask));
        OffWeights: weights_q <= (3 * WeightBits)'(merge(WordBits'(weights_q), w_data_q, w_mask));
        OffQuota: quota_q <= (3 * QuotaBits)'(merge(WordBits'(quota_q), w_data_q, w_mask));
        OffMemTimeout:
        mem_timeout_q <= TimeoutBits'(merge(WordBits'(mem_timeout_q), w_data_q, w_mask));
        OffModTimeout:
        mod_timeout_q <= TimeoutBits'(merge(WordBits'(mod_timeout_q), w_data_q, w_mask));
        OffBucket: bucket_q <= BucketBits'(merge(WordBits'(bucket_q), w_data_q, w_mask));
        OffIrqEnable: irq_enable_q <= IrqBits'(merge(WordBits'(irq_enable_q), w_data_q, w_mask));
        default: ;
      endcase
    end
  end

  // status bits, set wins over a clear in the same cycle
  always_comb begin
    stream_done_set = '0;
    stream_done_set[StreamDoneStop+:Acq] = stop_done_i;
    stream_done_set[StreamDoneFlush+:Acq] = flush_done_i;
    stream_done_set[StreamDoneError+:Acq] = done_error_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_error_q    <= 1'b0;
      stream_done_q  <= '0;
      errlog_count_q <= '0;
      irq_q          <= '0;
    end else begin
      if (err_irq_i) begin
        irq_error_q <= 1'b1;
      end else if (switch_write && write_offset == OffIrqStatus && (w_data_q[IrqError] &&
                                                                     w_strb_q[0])) begin
        irq_error_q <= 1'b0;
      end
      if (switch_write && write_offset == OffStreamDone) begin
        stream_done_q <= (stream_done_q & ~(w_data_q & w_mask)) | stream_done_set;
      end else begin
        stream_done_q <= stream_done_q | stream_done_set;
      end
      if (err_irq_i && !errlog_pop) begin
        if (32'(errlog_count_q) < Cfg.errlog_depth) begin
          errlog_count_q <= errlog_count_q + 1'b1;
        end
      end else if (!err_irq_i && errlog_pop && errlog_count_q != '0) begin
        errlog_count_q <= errlog_count_q - 1'b1;
      end
      irq_q <= irq_status & irq_enable_q;
    end
  end

  assign irq_status[IrqError] = irq_error_q;
  assign irq_status[IrqStreamDone] = (stream_done_q != '0);
  assign irq_status[IrqEvent] = (event_count != '0);
  assign irq_o = irq_q;

  // host event queue
  crn_fifo #(
      .Width(MsgWidth),
      .Depth(Cfg.event_fifo_depth),
      .Ram  (1'b0)
  ) u_events (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(host_event_valid_i),
      .push_ready_o(host_event_ready_o),
      .push_data_i (host_event_msg_i),
      .pop_valid_o (event_valid),
      .pop_ready_i (event_pop),
      .pop_data_o  (event_head),
      .count_o     (event_count)
  );

  // The circuit table shows an accepted change in entry_i before its hand-over, so the rings in
  // force are held from the last cycle with nothing pending or with the entry handed over. A fence
  // in the cycle of a hand-over pends the next entry at once.
  logic [Acq-1:0][RingsMax-1:0] rings_in_force;
  logic [Acq-1:0][RingsMax-1:0] rings_held_q;

  always_comb begin
    for (int unsigned s = 0; s < Acq; s++) begin
      if (entry_pending_i[s] && !entry_apply_i[s]) begin
        rings_in_force[s] = rings_held_q[s];
      end else begin
        rings_in_force[s] = entry_i[s].enable ? entry_i[s].ring_mask : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rings_held_q <= '0;
    end else begin
      rings_held_q <= rings_in_force;
    end
  end

  // stream registers
  for (genvar s = 0; s < Acq; s++) begin : gen_stream
    assign stream_write[s] = write_start && (write_region == RegionStream) &&
        (write_stream == StreamIndexBits'(s));

    crn_regs_stream u_stream (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .wr_i           (stream_write[s]),
        .wr_word_i      (aw_addr_q[OffsetBits-1:2]),
        .wr_data_i      (w_data_q),
        .wr_mask_i      (w_mask),
        .rd_word_i      (ar_addr_q[OffsetBits-1:2]),
        .rd_data_o      (stream_read_data[s]),
        .rd_hit_o       (stream_read_hit[s]),
        .wr_hit_o       (stream_write_hit[s]),
        .commit_o       (commit_o[s]),
        .commit_entry_o (commit_entry_o[s]),
        .commit_busy_i  (commit_busy_i[s]),
        .commit_done_i  (commit_done_i[s]),
        .commit_reject_i(commit_reject_i[s]),
        .arm_o          (arm_o[s]),
        .stop_o         (stop_o[s]),
        .flush_o        (flush_o[s]),
        .reg_return_i   (reg_return_i[s]),
        .state_i        (state_i[s]),
        .trig_rec_i     (trig_rec_i[s]),
        .accepted_seq_i (accepted_seq_i[s]),
        .stat_discard_i (stat_discard_i[s]),
        .rings_i        (rings_in_force[s])
    );
  end

  // register port
  always_comb begin
    reg_rsp_o = '0;
    reg_rsp_o.aw_ready = aw_ready_q;
    reg_rsp_o.w_ready = w_ready_q;
    reg_rsp_o.ar_ready = ar_ready_q;
    reg_rsp_o.b_valid = b_valid;
    reg_rsp_o.b_resp = b_resp;
    reg_rsp_o.r_valid = r_valid;
    reg_rsp_o.r_resp = r_resp;
    reg_rsp_o.r_data = r_data;
  end

  // switch-wide settings
  always_comb begin
    sw_cfg_o = '0;
    for (int unsigned r = 0; r < 3; r++) begin
      sw_cfg_o.weight[r] = weights_q[r*WeightBits+:WeightBits];
      sw_cfg_o.quota[r]  = quota_q[r*QuotaBits+:QuotaBits];
    end
    sw_cfg_o.mem_timeout = mem_timeout_q;
    sw_cfg_o.mod_timeout = mod_timeout_q;
    sw_cfg_o.bucket_interval[BucketHost] = bucket_q[IntervalBits-1:0];
    sw_cfg_o.bucket_depth[BucketHost] = bucket_q[IntervalBits+:DepthBits];
    for (int unsigned a = 0; a < AcqBuckets; a++) begin
      sw_cfg_o.bucket_interval[a] = bucket_acq[a][IntervalBits-1:0];
      sw_cfg_o.bucket_depth[a] = bucket_acq[a][IntervalBits+:DepthBits];
    end
    sw_cfg_o.mem_top_pages = mem_top_q;
    sw_cfg_o.quantum = quantum;
    sw_cfg_o.contain_reset_cycles = contain_reset;
  end

  // per-port settings and the statistics snapshot
  crn_regs_ports u_ports (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_i           (switch_write),
      .wr_offset_i    (write_offset),
      .wr_data_i      (w_data_q),
      .wr_mask_i      (w_mask),
      .wr_hit_o       (ports_wr_hit),
      .rd_offset_i    (read_offset),
      .rd_data_o      (ports_rd_data),
      .rd_hit_o       (ports_rd_hit),
      .quantum_o      (quantum),
      .contain_reset_o(contain_reset),
      .port_enable_o  (port_enable_o),
      .bucket_acq_o   (bucket_acq),
      .stats_snap_o   (stats_snap_o)
  );

  // address held since the cycle before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_waited_q <= 1'b0;
    end else begin
      ar_waited_q <= ar_held_q && !read_start;
    end
  end

  assign stats_rd_word_o = ar_addr_q[2+:StatWordBits];
  assign stats_wr_word_o = aw_addr_q[2+:StatWordBits];

`ifndef SYNTHESIS
  initial begin
    assert (Acq >= 2 && Acq <= 8)
    else $fatal(1, "stream registers are laid out for two to eight ports");
  end

  one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_start && write_start));
  r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_rsp_o.r_valid && !reg_req_i.r_ready |=> reg_rsp_o.r_valid && $stable(
      reg_rsp_o.r_data
  ) && $stable(
      reg_rsp_o.r_resp
  ));
  b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_rsp_o.b_valid && !reg_req_i.b_ready |=> reg_rsp_o.b_valid && $stable(
      reg_rsp_o.b_resp
  ));
  ar_master_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_req_i.ar_valid && !reg_rsp_o.ar_ready |=> reg_req_i.ar_valid && $stable(
      reg_req_i.ar_addr
  ));
  aw_master_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_req_i.aw_valid && !reg_rsp_o.aw_ready |=> reg_req_i.aw_valid && $stable(
      reg_req_i.aw_addr
  ));
  w_master_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_req_i.w_valid && !reg_rsp_o.w_ready |=> reg_req_i.w_valid && $stable(
      reg_req_i.w_data
  ) && $stable(
      reg_req_i.w_strb
  ));
  open_written_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mod_open_o == mod_open && (!mod_open || mod_port_o == (read_send ? read_port : write_port)));
  open_with_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mod_open_o |-> mod_ready_i);
  open_of_live_module :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mod_open_o |-> !fence[mod_port_o] && 32'(mod_port_o) < Acq);
  region_of_held_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ar_held_q |-> ar_region_q == region_of(
      ar_addr_q[LiteAddrBits-1:8]
  )) and(aw_held_q |-> aw_region_q == region_of(
      aw_addr_q[LiteAddrBits-1:8]
  )));
  stats_read_address_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_start && (read_region == RegionStats) |-> $stable(
      ar_addr_q
  ));
  errlog_pop_with_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) errlog_pop_o |-> errlog_valid_i);
  window_strobes_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_send |-> w_strb_q == '1);
  start_of_held_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_start |-> ar_held_q && r_room);
  start_of_held_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_start |-> aw_held_q && w_held_q && b_room);
  ready_while_nothing_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_rsp_o.ar_ready |-> !ar_held_q);
  fenced_mark_of_held_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ar_fenced_q |-> ar_held_q && read_window) and (aw_fenced_q |-> aw_held_q && w_held_q &&
      write_window));
`endif

endmodule
