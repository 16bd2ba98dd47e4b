module crn_stats
  import crn_pkg::*;
#(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    parameter type sub_req_t = crn_pkg::crn_sub_req_t,
    parameter type sub_rsp_t = crn_pkg::crn_sub_rsp_t,
    parameter type mem_req_t = crn_pkg::crn_mem_req_t,
    parameter type mem_rsp_t = crn_pkg::crn_mem_rsp_t,
    localparam int unsigned Acq = Cfg.acq_ports,
    localparam int unsigned Mem = Cfg.mem_ports,
    localparam int unsigned Pe = Cfg.pe_ports,
    localparam int unsigned Req = Cfg.req_ports,
    localparam int unsigned EventClasses = 1 + Cfg.pe_ports
) (
    input logic clk_i,
    input logic rst_ni,

    input crn_acq_stat_t [Acq-1:0] acq_stat_i,

    // only handshakes, IDs, lengths, responses and opcodes are counted
    // verilator lint_off UNUSEDSIGNAL
    input mem_req_t     [          Mem-1:0]               mem_req_i,
    input mem_rsp_t     [          Mem-1:0]               mem_rsp_i,
    input sub_req_t     [          Req-1:0]               sub_req_i,
    input sub_rsp_t     [          Req-1:0]               sub_rsp_i,
    input logic         [           Pe-1:0][DataBits-1:0] pe_data_i,
    input crn_pe_side_t [           Pe-1:0]               pe_side_i,
    input crn_barrier_t [          Acq-1:0]               barrier_i,
    input logic         [BucketSources-1:0]               bucket_hold_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [ Cfg.mem_tags-1:0][ ReqBits-1:0] tag_owner_i,
    input logic         [          Req-1:0]               tag_req_i,
    input logic         [          Req-1:0]               tag_gnt_i,
    input logic         [           Pe-1:0]               pe_valid_i,

    input logic [Acq-1:0]                   resp_take_i,
    input logic [Acq-1:0][EventClasses-1:0] event_take_i,
    input logic [Acq-1:0]                   barrier_take_i,
    input logic                             host_req_take_i,
    input logic                             order_take_i,
    input logic                             contain_take_i,

    input logic [ContainPorts-1:0] contain_start_i,

    input  crn_stat_snap_t                    snap_i,
    input  logic           [StatWordBits-1:0] rd_word_i,
    output logic           [LiteDataBits-1:0] rd_data_o,
    output logic                              rd_hit_o,
    output logic                              rd_ready_o,
    input  logic           [StatWordBits-1:0] wr_word_i,
    output logic                              wr_hit_o
);

  localparam int unsigned WordBits = LiteDataBits;
  localparam int unsigned CountBits = 32;
  localparam int unsigned ErrorBits = 16;
  localparam int unsigned Slots = 8;
  localparam int unsigned Offsets = 16;
  localparam int unsigned CtlSlots = 64;
  localparam int unsigned AcqCounters = 12;
  localparam int unsigned MemCounters = 11;
  localparam int unsigned ReqCounters = 6;
  localparam int unsigned PeCounters = 5;
  localparam int unsigned CtlSources = 11;
  localparam int unsigned CtlOrder = 9;
  localparam int unsigned CtlContain = 10;
  localparam int unsigned MemSources = 4;
  localparam int unsigned LenBits = 9;
  localparam int unsigned BeatSumBits = LenBits + 1;
  localparam int unsigned TagIndexBits = $clog2(Cfg.mem_tags);
  localparam int unsigned TakeBits = 3;

  // acquisition counters
  localparam int unsigned AcqBulk = 0;
  localparam int unsigned AcqPacket = 1;
  localparam int unsigned AcqCtl = 2;
  localparam int unsigned AcqPreempt = 7;
  localparam int unsigned AcqNoCredit = 8;
  localparam int unsigned AcqSegDrop = 9;
  localparam int unsigned AcqGap = 10;
  localparam int unsigned AcqGapBeats = 11;

  // memory counters
  localparam int unsigned MemBursts = 0;
  localparam int unsigned MemBeats = 4;
  localparam int unsigned MemStall = 8;
  localparam int unsigned MemWriteErr = 9;
  localparam int unsigned MemReadErr = 10;

  // requester counters
  localparam int unsigned ReqReadBursts = 0;
  localparam int unsigned ReqReadBeats = 1;
  localparam int unsigned ReqWriteBursts = 2;
  localparam int unsigned ReqWriteBeats = 3;
  localparam int unsigned ReqTagWait = 4;
  localparam int unsigned ReqErrors = 5;

  // address of a word in the block: group, instance and counter, or in the control group
  // source and register
  localparam int unsigned GroupBits = 3;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned OffsetBits = $clog2(Offsets);
  localparam int unsigned SourceBits = $clog2(CtlSlots);

  typedef struct packed {
    logic [GroupBits-1:0] group;
    logic [SlotBits-1:0] slot;
    logic [OffsetBits-1:0] offset;
  } word_addr_t;

  typedef struct packed {
    logic [GroupBits-1:0] group;
    logic [SourceBits-1:0] source;
    logic hold;
  } ctl_addr_t;

  typedef union packed {
    word_addr_t word;
    ctl_addr_t ctl;
  } stat_addr_t;

  localparam logic [GroupBits-1:0] GroupAcq = GroupBits'(StatGroupAcq);
  localparam logic [GroupBits-1:0] GroupMem = GroupBits'(StatGroupMem);
  localparam logic [GroupBits-1:0] GroupReq = GroupBits'(StatGroupReq);
  localparam logic [GroupBits-1:0] GroupPe = GroupBits'(StatGroupPe);
  localparam logic [GroupBits-1:0] GroupCtl = GroupBits'(StatGroupCtl);
  localparam logic [GroupBits-1:0] GroupContain = GroupBits'(StatGroupContain);

  function automatic logic word_hit(logic [StatWordBits-1:0] word);
    stat_addr_t addr;
    addr = stat_addr_t'(word);
    case (addr.word.group)
      GroupAcq: word_hit = (32'(addr.word.slot) < Acq) && (32'(addr.word.offset) < AcqCounters);
      GroupMem: word_hit = (32'(addr.word.slot) < Mem) && (32'(addr.word.offset) < MemCounters);
      GroupReq: word_hit = (32'(addr.word.slot) < Req) && (32'(addr.word.offset) < ReqCounters);
      GroupPe: word_hit = (32'(addr.word.slot) < Pe) && (32'(addr.word.offset) < PeCounters);
      GroupCtl:
      word_hit = (32'(addr.ctl.source) < Acq) ||
          ((32'(addr.ctl.source) >= BucketHost) && (32'(addr.ctl.source) < CtlSources));
      GroupContain: word_hit = (addr.word.slot == '0) && (32'(addr.word.offset) < ContainPorts);
      default: word_hit = 1'b0;
    endcase
  endfunction

  // memory port source: circuits, then the owner of the tag
  function automatic logic [MemSources-1:0] source_of(logic [MemIdBits-1:0] id,
                                                      logic [ReqBits-1:0] owner);
    if (id[MemIdBits-1]) begin
      source_of = MemSources'(1);
    end else begin
      case (owner)
        2'd0: source_of = MemSources'(2);
        2'd1: source_of = MemSources'(4);
        2'd2: source_of = MemSources'(8);
        default: source_of = '0;
      endcase
    end
  endfunction

  // snapshot: captured one cycle after the request, reads wait one more cycle for the copies
  crn_stat_snap_t snap_q;
  logic settle_q;
  logic [StatGroups-1:0] capture;
  logic clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q   <= '0;
      settle_q <= 1'b0;
    end else begin
      snap_q   <= snap_i;
      settle_q <= snap_q.valid;
    end
  end

  assign capture = {StatGroups{snap_q.valid}} & snap_q.groups;
  assign clear   = snap_q.clear;

  // read copies, padded to whole address fields
  logic [Slots-1:0][Offsets-1:0][WordBits-1:0] acq_word;
  logic [Slots-1:0][Offsets-1:0][WordBits-1:0] mem_word;
  logic [Slots-1:0][Offsets-1:0][WordBits-1:0] req_word;
  logic [Slots-1:0][Offsets-1:0][WordBits-1:0] pe_word;
  logic [CtlSlots-1:0][1:0][WordBits-1:0] ctl_word;
  logic [Offsets-1:0][WordBits-1:0] contain_word;

  // acquisition ports
  crn_acq_stat_t [Acq-1:0] acq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_q <= '0;
    end else begin
      acq_q <= acq_stat_i;
    end
  end

  for (genvar a = 0; a < Slots; a++) begin : gen_acq
    for (genvar k = 0; k < Offsets; k++) begin : gen_counter
      if (a < Acq && k < AcqCounters) begin : gen_used
        localparam int unsigned IncBits = (k == AcqGapBeats) ? GapBeatBits : 1;
        logic [  IncBits-1:0] inc;
        logic [CountBits-1:0] value;

        if (k == AcqBulk) begin : gen_bulk
          assign inc = acq_q[a].bulk;
        end else if (k == AcqPacket) begin : gen_packet
          assign inc = acq_q[a].packet;
        end else if (k < AcqPreempt) begin : gen_ctl
          assign inc = acq_q[a].ctl[k-AcqCtl];
        end else if (k == AcqPreempt) begin : gen_preempt
          assign inc = acq_q[a].preempt;
        end else if (k == AcqNoCredit) begin : gen_no_credit
          assign inc = acq_q[a].no_credit;
        end else if (k == AcqSegDrop) begin : gen_seg_drop
          assign inc = acq_q[a].seg_drop;
        end else if (k == AcqGap) begin : gen_gap
          assign inc = acq_q[a].gap;
        end else begin : gen_gap_beats
          assign inc = acq_q[a].gap_beats;
        end

        crn_stats_counter #(
            .Width   (CountBits),
            .IncBits (IncBits),
            .Saturate(k == AcqNoCredit)
        ) u_counter (
            .clk_i    (clk_i),
            .rst_ni   (rst_ni),
            .inc_i    (inc),
            .capture_i(capture[StatGroupAcq]),
            .clear_i  (clear && capture[StatGroupAcq]),
            .value_o  (value)
        );

        assign acq_word[a][k] = value;
      end else begin : gen_unused
        assign acq_word[a][k] = '0;
      end
    end
  end

  // memory ports
  for (genvar m = 0; m < Slots; m++) begin : gen_mem
    if (m < Mem) begin : gen_used
      logic aw_q;
      logic ar_q;
      logic [MemIdBits-1:0] aw_id_q;
      logic [MemIdBits-1:0] ar_id_q;
      logic [LenBits-1:0] aw_beats_q;
      logic [LenBits-1:0] ar_beats_q;
      logic stall_q;
      logic write_err_q;
      logic read_err_q;
      logic [MemSources-1:0] aw_source;
      logic [MemSources-1:0] ar_source;
      logic [MemSources-1:0][1:0] burst_inc;
      logic [MemSources-1:0][BeatSumBits-1:0] beat_inc;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          aw_q        <= 1'b0;
          ar_q        <= 1'b0;
          aw_id_q     <= '0;
          ar_id_q     <= '0;
          aw_beats_q  <= '0;
          ar_beats_q  <= '0;
          stall_q     <= 1'b0;
          write_err_q <= 1'b0;
          read_err_q  <= 1'b0;
        end else begin
          aw_q <= mem_req_i[m].aw_valid && mem_rsp_i[m].aw_ready;
          ar_q <= mem_req_i[m].ar_valid && mem_rsp_i[m].ar_ready;
          aw_id_q <= mem_req_i[m].aw.id;
          ar_id_q <= mem_req_i[m].ar.id;
          aw_beats_q <= LenBits'(mem_req_i[m].aw.len) + 1'b1;
          ar_beats_q <= LenBits'(mem_req_i[m].ar.len) + 1'b1;
          stall_q <= (mem_req_i[m].aw_valid && !mem_rsp_i[m].aw_ready) ||
              (mem_req_i[m].w_valid && !mem_rsp_i[m].w_ready) ||
              (mem_req_i[m].ar_valid && !mem_rsp_i[m].ar_ready);
          write_err_q <= mem_rsp_i[m].b_valid && mem_req_i[m].b_ready && mem_rsp_i[m].b.resp[1];
          read_err_q <= mem_rsp_i[m].r_valid && mem_req_i[m].r_ready && mem_rsp_i[m].r.resp[1];
        end
      end

      // a tag keeps its owner until its response, which comes after this cycle
      assign aw_source = aw_q ? source_of(aw_id_q, tag_owner_i[aw_id_q[TagIndexBits-1:0]]) : '0;
      assign ar_source = ar_q ? source_of(ar_id_q, tag_owner_i[ar_id_q[TagIndexBits-1:0]]) : '0;

      always_comb begin
        for (int unsigned s = 0; s < MemSources; s++) begin
          burst_inc[s] = 2'(aw_source[s]) + 2'(ar_source[s]);
          beat_inc[s] = (aw_source[s] ? BeatSumBits'(aw_beats_q) : '0) +
              (ar_source[s] ? BeatSumBits'(ar_beats_q) : '0);
        end
      end

      for (genvar k = 0; k < Offsets; k++) begin : gen_counter
        if (k < MemCounters) begin : gen_used
          localparam bit Errors = (k == MemWriteErr) || (k == MemReadErr);
          localparam int unsigned Width = Errors ? ErrorBits : CountBits;
          localparam int unsigned IncBits = (k < MemBeats) ? 2 : (k < MemStall) ? BeatSumBits : 1;
          logic [IncBits-1:0] inc;
          logic [  Width-1:0] value;

          if (k < MemBeats) begin : gen_bursts
            assign inc = burst_inc[k-MemBursts];
          end else if (k < MemStall) begin : gen_beats
            assign inc = beat_inc[k-MemBeats];
          end else if (k == MemStall) begin : gen_stall
            assign inc = stall_q;
          end else if (k == MemWriteErr) begin : gen_write_err
            assign inc = write_err_q;
          end else begin : gen_read_err
            assign inc = read_err_q;
          end

          crn_stats_counter #(
              .Width   (Width),
              .IncBits (IncBits),
              .Saturate(Errors || (k == MemStall))
          ) u_counter (
              .clk_i    (clk_i),
              .rst_ni   (rst_ni),
              .inc_i    (inc),
              .capture_i(capture[StatGroupMem]),
              .clear_i  (clear && capture[StatGroupMem]),
              .value_o  (value)
          );

          assign mem_word[m][k] = WordBits'(value);
        end else begin : gen_unused
          assign mem_word[m][k] = '0;
        end
      end
    end else begin : gen_unused
      assign mem_word[m] = '0;
    end
  end

  // requesters
  for (genvar r = 0; r < Slots; r++) begin : gen_req
    if (r < Req) begin : gen_used
      logic ar_q;
      logic aw_q;
      logic [LenBits-1:0] ar_beats_q;
      logic [LenBits-1:0] aw_beats_q;
      logic wait_q;
      logic write_err_q;
      logic read_err_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ar_q        <= 1'b0;
          aw_q        <= 1'b0;
          ar_beats_q  <= '0;
          aw_beats_q  <= '0;
          wait_q      <= 1'b0;
          write_err_q <= 1'b0;
          read_err_q  <= 1'b0;
        end else begin
          ar_q <= sub_req_i[r].ar_valid && sub_rsp_i[r].ar_ready;
          aw_q <= sub_req_i[r].aw_valid && sub_rsp_i[r].aw_ready;
          ar_beats_q <= LenBits'(sub_req_i[r].ar.len) + 1'b1;
          aw_beats_q <= LenBits'(sub_req_i[r].aw.len) + 1'b1;
          wait_q <= tag_req_i[r] && !tag_gnt_i[r];
          write_err_q <= sub_rsp_i[r].b_valid && sub_req_i[r].b_ready && sub_rsp_i[r].b.resp[1];
          read_err_q <= sub_rsp_i[r].r_valid && sub_req_i[r].r_ready && sub_rsp_i[r].r.resp[1];
        end
      end

      for (genvar k = 0; k < Offsets; k++) begin : gen_counter
        if (k < ReqCounters) begin : gen_used
          localparam int unsigned Width = (k == ReqErrors) ? ErrorBits : CountBits;
          localparam int unsigned IncBits = (k == ReqReadBeats || k == ReqWriteBeats) ? LenBits :
              (k == ReqErrors) ? 2 : 1;
          logic [IncBits-1:0] inc;
          logic [  Width-1:0] value;

          if (k == ReqReadBursts) begin : gen_read_bursts
            assign inc = ar_q;
          end else if (k == ReqReadBeats) begin : gen_read_beats
            assign inc = ar_q ? ar_beats_q : '0;
          end else if (k == ReqWriteBursts) begin : gen_write_bursts
            assign inc = aw_q;
          end else if (k == ReqWriteBeats) begin : gen_write_beats
            assign inc = aw_q ? aw_beats_q : '0;
          end else if (k == ReqTagWait) begin : gen_tag_wait
            assign inc = wait_q;
          end else begin : gen_errors
            assign inc = 2'(write_err_q) + 2'(read_err_q);
          end

          crn_stats_counter #(
              .Width   (Width),
              .IncBits (IncBits),
              .Saturate(k == ReqTagWait || k == ReqErrors)
          ) u_counter (
              .clk_i    (clk_i),
              .rst_ni   (rst_ni),
              .inc_i    (inc),
              .capture_i(capture[StatGroupReq]),
              .clear_i  (clear && capture[StatGroupReq]),
              .value_o  (value)
          );

          assign req_word[r][k] = WordBits'(value);
        end else begin : gen_unused
          assign req_word[r][k] = '0;
        end
      end
    end else begin : gen_unused
      assign req_word[r] = '0;
    end
  end

  // processing links
  for (genvar q = 0; q < Slots; q++) begin : gen_pe
    if (q < Pe) begin : gen_used
      logic [PeCounters-1:0] event_q;
      crn_opcode_e opcode;

      assign opcode = crn_opcode_e'(pe_data_i[q][MsgBits-1-:$bits(crn_opcode_e)]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          event_q <= '0;
        end else begin
          event_q[0] <= pe_valid_i[q] && !pe_side_i[q].ctl;
          event_q[1] <= pe_valid_i[q] && !pe_side_i[q].ctl && pe_side_i[q].last;
          event_q[2] <= pe_valid_i[q] && pe_side_i[q].ctl && (opcode == OpEvent);
          event_q[3] <= pe_valid_i[q] && !pe_side_i[q].ctl && pe_side_i[q].abort;
          event_q[4] <= pe_valid_i[q] && pe_side_i[q].ctl && (opcode == OpGapEvent);
        end
      end

      for (genvar k = 0; k < Offsets; k++) begin : gen_counter
        if (k < PeCounters) begin : gen_used
          logic [CountBits-1:0] value;

          crn_stats_counter #(
              .Width   (CountBits),
              .IncBits (1),
              .Saturate(1'b0)
          ) u_counter (
              .clk_i    (clk_i),
              .rst_ni   (rst_ni),
              .inc_i    (event_q[k]),
              .capture_i(capture[StatGroupPe]),
              .clear_i  (clear && capture[StatGroupPe]),
              .value_o  (value)
          );

          assign pe_word[q][k] = value;
        end else begin : gen_unused
          assign pe_word[q][k] = '0;
        end
      end
    end else begin : gen_unused
      assign pe_word[q] = '0;
    end
  end

  // control sources: modules, host, ordering unit, containment unit
  logic [CtlSources-1:0][TakeBits-1:0] sent_q;
  logic [BucketSources-1:0] hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
      hold_q <= '0;
    end else begin
      sent_q <= '0;
      hold_q <= '0;
      for (int unsigned a = 0; a < Acq; a++) begin
        sent_q[a] <= TakeBits'(resp_take_i[a]) + TakeBits'($countones(
            event_take_i[a]
        )) + TakeBits'(barrier_take_i[a] && (barrier_i[a].source == BarModule));
        hold_q[a] <= bucket_hold_i[a];
      end
      sent_q[BucketHost] <= TakeBits'(host_req_take_i);
      sent_q[CtlOrder]   <= TakeBits'(order_take_i);
      sent_q[CtlContain] <= TakeBits'(contain_take_i);
      hold_q[BucketHost] <= bucket_hold_i[BucketHost];
    end
  end

  // module sources beyond the acquisition ports stay zero
  if (Acq < BucketHost) begin : gen_absent
    logic unused_absent;
    assign unused_absent = ^{sent_q[BucketHost-1:Acq], hold_q[BucketHost-1:Acq]};
  end

  for (genvar x = 0; x < CtlSlots; x++) begin : gen_ctl
    if (x < Acq || (x >= BucketHost && x < CtlSources)) begin : gen_used
      logic [CountBits-1:0] sent;

      crn_stats_counter #(
          .Width   (CountBits),
          .IncBits (TakeBits),
          .Saturate(1'b0)
      ) u_sent (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .inc_i    (sent_q[x]),
          .capture_i(capture[StatGroupCtl]),
          .clear_i  (clear && capture[StatGroupCtl]),
          .value_o  (sent)
      );

      assign ctl_word[x][0] = sent;

      if (x <= BucketHost) begin : gen_paced
        logic [CountBits-1:0] hold;

        crn_stats_counter #(
            .Width   (CountBits),
            .IncBits (1),
            .Saturate(1'b1)
        ) u_hold (
            .clk_i    (clk_i),
            .rst_ni   (rst_ni),
            .inc_i    (hold_q[x]),
            .capture_i(capture[StatGroupCtl]),
            .clear_i  (clear && capture[StatGroupCtl]),
            .value_o  (hold)
        );

        assign ctl_word[x][1] = hold;
      end else begin : gen_unpaced
        assign ctl_word[x][1] = '0;
      end
    end else begin : gen_unused
      assign ctl_word[x] = '0;
    end
  end

  // containment sequences per port
  logic [ContainPorts-1:0] contain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      contain_q <= '0;
    end else begin
      contain_q <= contain_start_i;
    end
  end

  for (genvar p = 0; p < Offsets; p++) begin : gen_contain
    if (p < ContainPorts) begin : gen_used
      logic [ErrorBits-1:0] value;

      crn_stats_counter #(
          .Width   (ErrorBits),
          .IncBits (1),
          .Saturate(1'b1)
      ) u_counter (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .inc_i    (contain_q[p]),
          .capture_i(capture[StatGroupContain]),
          .clear_i  (clear && capture[StatGroupContain]),
          .value_o  (value)
      );

      assign contain_word[p] = WordBits'(value);
    end else begin : gen_unused
      assign contain_word[p] = '0;
    end
  end

  // registered read of the word of the cycle before, ready while no capture is open
  logic [WordBits-1:0] rd_data_q;
  logic rd_hit_q;
  logic [WordBits-1:0] rd_select;
  stat_addr_t rd_addr;

  assign rd_addr = stat_addr_t'(rd_word_i);

  always_comb begin
    case (rd_addr.word.group)
      GroupAcq: rd_select = acq_word[rd_addr.word.slot][rd_addr.word.offset];
      GroupMem: rd_select = mem_word[rd_addr.word.slot][rd_addr.word.offset];
      GroupReq: rd_select = req_word[rd_addr.word.slot][rd_addr.word.offset];
      GroupPe: rd_select = pe_word[rd_addr.word.slot][rd_addr.word.offset];
      GroupCtl: rd_select = ctl_word[rd_addr.ctl.source][rd_addr.ctl.hold];
      GroupContain: rd_select = contain_word[rd_addr.word.offset];
      default: rd_select = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_q <= '0;
      rd_hit_q  <= 1'b0;
    end else begin
      rd_data_q <= word_hit(rd_word_i) ? rd_select : '0;
      rd_hit_q  <= word_hit(rd_word_i);
    end
  end

  assign rd_data_o  = rd_data_q;
  assign rd_hit_o   = rd_hit_q;
  assign rd_ready_o = !snap_i.valid && !snap_q.valid && !settle_q;
  assign wr_hit_o   = word_hit(wr_word_i);

`ifndef SYNTHESIS
  initial begin
    assert (Acq <= Slots && Mem <= Slots && Req <= Slots && Pe <= Slots)
    else $fatal(1, "statistics blocks hold eight instances");
    assert (Acq <= BucketHost)
    else $fatal(1, "acquisition sources overlap the host source");
    assert ($bits(word_addr_t) == StatWordBits && $bits(ctl_addr_t) == StatWordBits)
    else $fatal(1, "statistics word address fields do not fill the word");
  end

  clear_needs_snapshot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snap_i.clear |-> snap_i.valid);
  groups_with_snapshot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snap_i.groups != '0 |-> snap_i.valid);
  snapshot_spaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snap_i.valid |=> !snap_i.valid);
  for (genvar m = 0; m < Mem; m++) begin : gen_mem_checks
    circuit_only_writes :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mem_req_i[m].ar_valid |-> !mem_req_i[m].ar.id[MemIdBits-1]);
    tag_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mem_req_i[m].aw_valid && !mem_req_i[m].aw.id[MemIdBits-1] |->
        32'(mem_req_i[m].aw.id) < Cfg.mem_tags);
  end
`endif

endmodule
