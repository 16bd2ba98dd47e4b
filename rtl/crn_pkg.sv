package crn_pkg;

  // fixed link and bus formats
  localparam int unsigned DataBits = 512;
  localparam int unsigned StrbBits = DataBits / 8;
  localparam int unsigned BeatBytes = DataBits / 8;
  localparam int unsigned AddrBits = 40;
  localparam int unsigned MemPortBits = 2;
  localparam int unsigned LocalAddrBits = AddrBits - MemPortBits;
  localparam int unsigned InterleaveBit = 12;
  localparam int unsigned MemIdBits = 8;
  localparam int unsigned SubIdBits = 6;
  localparam int unsigned LiteAddrBits = 32;
  localparam int unsigned LiteDataBits = 32;
  localparam int unsigned MsgBits = 64;
  localparam int unsigned SeqBits = 64;
  localparam int unsigned StreamBits = 3;
  localparam int unsigned TrigIdBits = 4;
  localparam int unsigned NodeBits = 4;
  localparam int unsigned MsgTagBits = 6;
  localparam int unsigned ModTagBits = 2;
  localparam int unsigned PayloadBits = 44;
  localparam int unsigned SegmentBeats = 64;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned BurstLenBits = 4;
  localparam int unsigned TagBits = 6;
  localparam int unsigned ReqBits = 2;
  localparam int unsigned PortIdBits = 4;
  localparam int unsigned ErrInfoBits = 24;

  // one configuration struct for every unit
  typedef struct packed {
    int unsigned acq_ports;
    int unsigned mem_ports;
    int unsigned pe_ports;
    int unsigned req_ports;
    int unsigned seg_buf_beats;
    int unsigned bulk_credits;
    int unsigned resp_credits;
    int unsigned barrier_credits;
    int unsigned event_credits;
    int unsigned cal_slots;
    int unsigned circ_max_slots;
    int unsigned port_max_slots;
    int unsigned port_max_circuits;
    int unsigned bucket_beats;
    int unsigned mem_tags;
    int unsigned req_max_tags;
    int unsigned rob_slots;
    int unsigned wbuf_bank_beats;
    int unsigned wbuf_cell_beats;
    int unsigned ctl_queue_depth;
    int unsigned event_fifo_depth;
    int unsigned errlog_depth;
    int unsigned trig_stages;
    int unsigned timer_bits;
    int unsigned mod_tags;
  } crn_cfg_t;

  localparam crn_cfg_t CrnCfgFull = '{
      acq_ports: 8,
      mem_ports: 4,
      pe_ports: 2,
      req_ports: 3,
      seg_buf_beats: 256,
      bulk_credits: 8,
      resp_credits: 4,
      barrier_credits: 2,
      event_credits: 4,
      cal_slots: 64,
      circ_max_slots: 27,
      port_max_slots: 54,
      port_max_circuits: 2,
      bucket_beats: 256,
      mem_tags: 64,
      req_max_tags: 32,
      rob_slots: 32,
      wbuf_bank_beats: 512,
      wbuf_cell_beats: 4,
      ctl_queue_depth: 4,
      event_fifo_depth: 16,
      errlog_depth: 16,
      trig_stages: 8,
      timer_bits: 20,
      mod_tags: 4
  };

  // reduced sizes for formal runs and layout; same formats, fewer and smaller resources
  localparam crn_cfg_t CrnCfgReduced = '{
      acq_ports: 2,
      mem_ports: 4,
      pe_ports: 2,
      req_ports: 3,
      seg_buf_beats: 128,
      bulk_credits: 8,
      resp_credits: 2,
      barrier_credits: 2,
      event_credits: 2,
      cal_slots: 64,
      circ_max_slots: 27,
      port_max_slots: 54,
      port_max_circuits: 2,
      bucket_beats: 128,
      mem_tags: 16,
      req_max_tags: 8,
      rob_slots: 8,
      wbuf_bank_beats: 64,
      wbuf_cell_beats: 4,
      ctl_queue_depth: 2,
      event_fifo_depth: 4,
      errlog_depth: 4,
      trig_stages: 8,
      timer_bits: 12,
      mod_tags: 2
  };

  // beats of a segment buffer waiting to be issued
  // verilator lint_off UNUSEDSIGNAL
  function automatic int unsigned crn_backlog_bits(crn_cfg_t cfg);
    return $clog2(cfg.seg_buf_beats) + 1;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // reorder slot number of a requester
  // verilator lint_off UNUSEDSIGNAL
  function automatic int unsigned crn_slot_bits(crn_cfg_t cfg);
    return $clog2(cfg.rob_slots);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // acquisition link sideband
  typedef enum logic [2:0] {
    ClsResp     = 3'd0,
    ClsBarrier  = 3'd1,
    ClsEventHost = 3'd2,
    ClsEventPe0 = 3'd3,
    ClsEventPe1 = 3'd4
  } crn_ctl_class_e;

  localparam int unsigned CtlClasses = 5;

  typedef struct packed {
    logic ctl;
    crn_ctl_class_e cls;
    logic first;
    logic last;
    logic mark;
    logic [TrigIdBits-1:0] trig_id;
  } crn_acq_side_t;

  // credit pulses returned to an acquisition module; responses are credited with each request
  typedef struct packed {
    logic bulk;
    logic barrier;
    logic event_host;
    logic event_pe0;
    logic event_pe1;
  } crn_acq_credit_t;

  // processing link sideband and credits
  typedef struct packed {
    logic ctl;
    logic first;
    logic last;
    logic abort;
    logic [StreamBits-1:0] stream;
  } crn_pe_side_t;

  typedef struct packed {
    logic bulk;
    logic ctl;
  } crn_pe_credit_t;

  // control messages
  typedef enum logic [5:0] {
    OpRegRead      = 6'h01,
    OpRegWrite     = 6'h02,
    OpRegReadResp  = 6'h03,
    OpRegWriteResp = 6'h04,
    OpEvent        = 6'h08,
    OpGapEvent     = 6'h09,
    OpStop         = 6'h10,
    OpFlush        = 6'h11,
    OpStopDone     = 6'h12,
    OpFlushDone    = 6'h13,
    OpPortUp       = 6'h18
  } crn_opcode_e;

  typedef enum logic [NodeBits-1:0] {
    NodeAcq0    = 4'd0,
    NodePe0     = 4'd8,
    NodePe1     = 4'd9,
    NodeHost    = 4'd10,
    NodeOrder   = 4'd11,
    NodeContain = 4'd12
  } crn_node_e;

  typedef struct packed {
    crn_opcode_e opcode;
    logic [NodeBits-1:0] src;
    logic [NodeBits-1:0] dst;
    logic [MsgTagBits-1:0] tag;
    logic [PayloadBits-1:0] payload;
  } crn_ctl_msg_t;

  localparam int unsigned ModRegIndexBits = 10;
  localparam int unsigned PayloadIndexLsb = 32;
  localparam int unsigned PayloadErrorBit = 32;

  // acquisition control link out: one word a cycle, trigger lane has absolute priority
  typedef struct packed {
    logic trig;
    logic [MsgBits-1:0] data;
  } crn_acq_ctl_t;

  // rings of a stream, at most one on each memory port
  localparam int unsigned RingsMax = 1 << MemPortBits;

  // stream configuration, one circuit table entry; ring_set clear keeps one ring with the rules of
  // a single-ring stream, on the one port of ring_mask
  typedef struct packed {
    logic enable;
    logic ring_set;
    logic [RingsMax-1:0] ring_mask;
    logic pe_enable;
    logic pe_port;
    logic [RingsMax-1:0][LocalAddrBits-1:0] ring_base;
    logic [RingsMax-1:0][LocalAddrBits-1:0] ring_size;
    logic [31:0] post_count;
    logic [4:0] slots;
  } crn_circ_entry_t;

  typedef enum logic [3:0] {
    RejNone         = 4'd0,
    RejSlotRange    = 4'd1,
    RejPortCircuits = 4'd2,
    RejPortSlots    = 4'd3,
    RejRing         = 4'd4,
    RejBusy         = 4'd5,
    RejReadBudget   = 4'd6,
    RejNoRing       = 4'd7,
    RejPortDown     = 4'd8
  } crn_reject_e;

  // circuit context of a memory port
  typedef struct packed {
    logic valid;
    logic retiring;
    logic [StreamBits-1:0] stream;
    logic [4:0] slots;
  } crn_circ_ctx_t;

  typedef enum logic [2:0] {
    StIdle      = 3'd0,
    StArmed     = 3'd1,
    StTriggered = 3'd2,
    StStopping  = 3'd3,
    StStopped   = 3'd4
  } crn_stream_state_e;

  // head of a stream's descriptor queue
  typedef struct packed {
    logic gap;
    logic closed;
    logic [MemPortBits-1:0] port;
    logic [SeqBits-1:0] seq;
    logic [SeqBits-1:0] end_seq;
    logic [LocalAddrBits-1:0] addr;
  } crn_desc_t;

  // gap record, written as one beat at the ring address of the first dropped segment
  localparam logic [31:0] GapMagic = 32'h4352_4e47;

  typedef struct packed {
    logic [DataBits-257:0] reserved;
    logic [63:0] addr;
    logic [63:0] beats;
    logic [63:0] first_seq;
    logic [31:0] magic;
    logic [23:0] zero;
    logic [7:0] stream;
  } crn_gap_record_t;

  // barrier handed from the stream to the ordering unit
  typedef enum logic [1:0] {
    BarModule      = 2'd0,
    BarRegister    = 2'd1,
    BarPostTrigger = 2'd2,
    BarContain     = 2'd3
  } crn_barrier_src_e;

  typedef struct packed {
    logic flush;
    crn_barrier_src_e source;
    logic [MsgTagBits-1:0] tag;
    logic [SeqBits-1:0] covered;
  } crn_barrier_t;

  // write acknowledge state of one circuit context
  typedef struct packed {
    logic pending;
    logic [SeqBits-1:0] oldest;
    logic timeout;
    logic error;
  } crn_ack_state_t;

  // issue position of one ring of a stream: whether it still owes beats, and its next beat
  typedef struct packed {
    logic owes;
    logic [SeqBits-1:0] seq;
  } crn_ring_issue_t;

  // trigger record, with the addresses of every ring
  typedef struct packed {
    logic done;
    logic marked;
    logic [63:0] timestamp;
    logic [RingsMax-1:0] trig_rings;
    logic [RingsMax-1:0] last_rings;
    logic [RingsMax-1:0] lost;
    logic [RingsMax-1:0][LocalAddrBits-1:0] trig_addr;
    logic [RingsMax-1:0][LocalAddrBits-1:0] last_addr;
    logic [31:0] gap_count;
    logic [31:0] drop_count;
  } crn_trig_rec_t;

  // requester memory burst, one virtual output queue entry
  typedef struct packed {
    logic write;
    logic [ReqBits-1:0] requester;
    logic [TagBits-1:0] tag;
    logic [LocalAddrBits-1:0] addr;
    logic [BurstLenBits-1:0] len;
  } crn_mem_cmd_t;

  // memory-port scheduler grant
  typedef struct packed {
    logic circuit;
    logic ctx;
    crn_mem_cmd_t cmd;
  } crn_grant_t;

  // error causes and ports
  typedef enum logic [3:0] {
    ErrNone            = 4'd0,
    ErrCreditOverflow  = 4'd1,
    ErrMalformedFlit   = 4'd2,
    ErrModuleTimeout   = 4'd3,
    ErrMemTimeout      = 4'd4,
    ErrMemUnknownId    = 4'd5,
    ErrMemBadRlast     = 4'd6,
    ErrMemUnexpectedB  = 4'd7,
    ErrAxiProtocol     = 4'd8
  } crn_err_cause_e;

  localparam logic [PortIdBits-1:0] PortAcq0 = 4'd0;
  localparam logic [PortIdBits-1:0] PortPe0 = 4'd8;
  localparam logic [PortIdBits-1:0] PortHost = 4'd10;
  localparam logic [PortIdBits-1:0] PortMem0 = 4'd11;

  // containment ports, every one but the host with a reset output
  localparam int unsigned ContainPorts = 15;
  localparam int unsigned ContainResets = ContainPorts - 1;
  localparam int unsigned ContainQuietCycles = 4096;

  typedef struct packed {
    crn_err_cause_e cause;
    logic [PortIdBits-1:0] port;
    logic [ErrInfoBits-1:0] info;
  } crn_err_t;

  // token buckets: the eight modules, then the host
  localparam int unsigned BucketSources = 9;
  localparam int unsigned BucketHost = 8;

  // switch-wide settings from the register block
  typedef struct packed {
    logic [2:0][7:0] weight;
    logic [7:0] quantum;
    logic [2:0][9:0] quota;
    logic [19:0] mem_timeout;
    logic [19:0] mod_timeout;
    logic [BucketSources-1:0][7:0] bucket_interval;
    logic [BucketSources-1:0][3:0] bucket_depth;
    logic [AddrBits-12:0] mem_top_pages;
    logic [15:0] contain_reset_cycles;
  } crn_sw_cfg_t;

  // axi4, subordinate side (host and processing engines)
  typedef struct packed {
    logic [SubIdBits-1:0] id;
    logic [AddrBits-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } crn_sub_ax_t;

  typedef struct packed {
    logic [DataBits-1:0] data;
    logic [StrbBits-1:0] strb;
    logic last;
  } crn_w_t;

  typedef struct packed {
    logic [SubIdBits-1:0] id;
    logic [1:0] resp;
  } crn_sub_b_t;

  typedef struct packed {
    logic [SubIdBits-1:0] id;
    logic [DataBits-1:0] data;
    logic [1:0] resp;
    logic last;
  } crn_sub_r_t;

  typedef struct packed {
    crn_sub_ax_t aw;
    logic aw_valid;
    crn_w_t w;
    logic w_valid;
    logic b_ready;
    crn_sub_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } crn_sub_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    crn_sub_b_t b;
    logic b_valid;
    logic ar_ready;
    crn_sub_r_t r;
    logic r_valid;
  } crn_sub_rsp_t;

  // axi4, memory side
  typedef struct packed {
    logic [MemIdBits-1:0] id;
    logic [AddrBits-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } crn_mem_ax_t;

  typedef struct packed {
    logic [MemIdBits-1:0] id;
    logic [1:0] resp;
  } crn_mem_b_t;

  typedef struct packed {
    logic [MemIdBits-1:0] id;
    logic [DataBits-1:0] data;
    logic [1:0] resp;
    logic last;
  } crn_mem_r_t;

  typedef struct packed {
    crn_mem_ax_t aw;
    logic aw_valid;
    crn_w_t w;
    logic w_valid;
    logic b_ready;
    crn_mem_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } crn_mem_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    crn_mem_b_t b;
    logic b_valid;
    logic ar_ready;
    crn_mem_r_t r;
    logic r_valid;
  } crn_mem_rsp_t;

  // axi4-lite register port
  typedef struct packed {
    logic [LiteAddrBits-1:0] aw_addr;
    logic [2:0] aw_prot;
    logic aw_valid;
    logic [LiteDataBits-1:0] w_data;
    logic [LiteDataBits/8-1:0] w_strb;
    logic w_valid;
    logic b_ready;
    logic [LiteAddrBits-1:0] ar_addr;
    logic [2:0] ar_prot;
    logic ar_valid;
    logic r_ready;
  } crn_lite_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic [1:0] b_resp;
    logic b_valid;
    logic ar_ready;
    logic [LiteDataBits-1:0] r_data;
    logic [1:0] r_resp;
    logic r_valid;
  } crn_lite_rsp_t;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExokay = 2'b01;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;

  // statistics events of an acquisition port, one cycle's worth
  localparam int unsigned GapBeatBits = 7;

  typedef struct packed {
    logic bulk;
    logic packet;
    logic [CtlClasses-1:0] ctl;
    logic preempt;
    logic no_credit;
    logic seg_drop;
    logic gap;
    logic [GapBeatBits-1:0] gap_beats;
  } crn_acq_stat_t;

  // statistics groups, in the bit order of STATS_SNAPSHOT
  localparam int unsigned StatGroups = 6;
  localparam int unsigned StatGroupAcq = 0;
  localparam int unsigned StatGroupMem = 1;
  localparam int unsigned StatGroupReq = 2;
  localparam int unsigned StatGroupPe = 3;
  localparam int unsigned StatGroupCtl = 4;
  localparam int unsigned StatGroupContain = 5;
  localparam int unsigned StatWordBits = 10;

  typedef struct packed {
    logic valid;
    logic clear;
    logic [StatGroups-1:0] groups;
  } crn_stat_snap_t;

endpackage
