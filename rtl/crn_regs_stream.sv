module crn_regs_stream
  import crn_pkg::*;
#(
    localparam int unsigned OffsetBits = 8,
    localparam int unsigned WordIndexBits = OffsetBits - 2,
    localparam int unsigned WordBits = LiteDataBits
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                     wr_i,
    input  logic [WordIndexBits-1:0] wr_word_i,
    input  logic [     WordBits-1:0] wr_data_i,
    input  logic [     WordBits-1:0] wr_mask_i,
    input  logic [WordIndexBits-1:0] rd_word_i,
    output logic [     WordBits-1:0] rd_data_o,
    output logic                     rd_hit_o,
    output logic                     wr_hit_o,

    output logic            commit_o,
    output crn_circ_entry_t commit_entry_o,
    input  logic            commit_busy_i,
    input  logic            commit_done_i,
    input  crn_reject_e     commit_reject_i,

    output logic arm_o,
    output logic stop_o,
    output logic flush_o,
    input logic [1:0] reg_return_i,

    input crn_stream_state_e                state_i,
    input crn_trig_rec_t                    trig_rec_i,
    input logic              [ SeqBits-1:0] accepted_seq_i,
    input logic              [        31:0] stat_discard_i,
    input logic              [RingsMax-1:0] rings_i
);

  // register offsets within the stream block
  localparam logic [OffsetBits-1:0] OffCfg = 8'h00;
  localparam logic [OffsetBits-1:0] OffRingBaseLo = 8'h04;
  localparam logic [OffsetBits-1:0] OffRingBaseHi = 8'h08;
  localparam logic [OffsetBits-1:0] OffRingSizeLo = 8'h0c;
  localparam logic [OffsetBits-1:0] OffRingSizeHi = 8'h10;
  localparam logic [OffsetBits-1:0] OffPostCount = 8'h14;
  localparam logic [OffsetBits-1:0] OffCommit = 8'h18;
  localparam logic [OffsetBits-1:0] OffCommitStatus = 8'h1c;
  localparam logic [OffsetBits-1:0] OffControl = 8'h20;
  localparam logic [OffsetBits-1:0] OffStatus = 8'h24;
  localparam logic [OffsetBits-1:0] OffTrigTsLo = 8'h28;
  localparam logic [OffsetBits-1:0] OffTrigTsHi = 8'h2c;
  localparam logic [OffsetBits-1:0] OffTrigAddrLo = 8'h30;
  localparam logic [OffsetBits-1:0] OffTrigAddrHi = 8'h34;
  localparam logic [OffsetBits-1:0] OffLastAddrLo = 8'h38;
  localparam logic [OffsetBits-1:0] OffLastAddrHi = 8'h3c;
  localparam logic [OffsetBits-1:0] OffGapCount = 8'h40;
  localparam logic [OffsetBits-1:0] OffDropCount = 8'h44;
  localparam logic [OffsetBits-1:0] OffAcceptedLo = 8'h48;
  localparam logic [OffsetBits-1:0] OffAcceptedHi = 8'h4c;
  localparam logic [OffsetBits-1:0] OffDiscardCount = 8'h50;
  localparam logic [OffsetBits-1:0] OffRingMask = 8'h58;
  localparam logic [OffsetBits-1:0] OffRingStatus = 8'h5c;
  localparam logic [OffsetBits-1:0] OffRingPairs = 8'h60;
  localparam logic [OffsetBits-1:0] OffRingRecords = 8'ha0;
  localparam logic [OffsetBits-1:0] OffLastRecord = 8'hdc;

  // registers of each ring, at 0x10 per memory port
  localparam int unsigned RingStrideBits = 4;
  localparam logic [1:0] RingBaseLo = 2'd0;
  localparam logic [1:0] RingBaseHi = 2'd1;
  localparam logic [1:0] RingSizeLo = 2'd2;
  localparam logic [1:0] RingSizeHi = 2'd3;
  localparam logic [1:0] RingTrigLo = 2'd0;
  localparam logic [1:0] RingTrigHi = 2'd1;
  localparam logic [1:0] RingLastLo = 2'd2;
  localparam logic [1:0] RingLastHi = 2'd3;

  // CFG fields
  localparam int unsigned CfgEnable = 0;
  localparam int unsigned CfgMemPortLsb = 1;
  localparam int unsigned CfgPeEnable = 3;
  localparam int unsigned CfgPePort = 4;
  localparam int unsigned CfgRingSet = 5;
  localparam int unsigned CfgSlotsLsb = 8;
  localparam int unsigned SlotBits = 5;
  localparam logic [WordBits-1:0] CfgMask = 32'h0000_1f3f;
  localparam int unsigned HiBits = LocalAddrBits - 32;

  // CONTROL and COMMIT_STATUS bits
  localparam int unsigned CtlArm = 0;
  localparam int unsigned CtlStop = 1;
  localparam int unsigned CtlFlush = 2;
  localparam int unsigned StatusRejectLsb = 2;

  logic [WordBits-1:0] cfg_q;
  logic [LocalAddrBits-1:0] ring_base_q;
  logic [LocalAddrBits-1:0] ring_size_q;
  logic [31:0] post_count_q;
  logic [RingsMax-1:0] ring_mask_q;
  logic [RingsMax-1:0][LocalAddrBits-1:0] pair_base_q;
  logic [RingsMax-1:0][LocalAddrBits-1:0] pair_size_q;
  logic rejected_q;
  crn_reject_e reason_q;
  logic commit_q;
  logic arm_q;
  logic stop_q;
  logic flush_q;
  logic [OffsetBits-1:0] write_word;
  logic [WordBits-1:0] strobed;

  // 0x54 and the offsets past the last ring record are not mapped
  function automatic logic offset_hit(logic [WordIndexBits-1:0] word);
    offset_hit = ({word, 2'b00} <= OffDiscardCount) ||
        (({word, 2'b00} >= OffRingMask) && ({word, 2'b00} <= OffLastRecord));
  endfunction

  function automatic logic [LocalAddrBits-1:0] merge_lo(
      logic [LocalAddrBits-1:0] old, logic [WordBits-1:0] data, logic [WordBits-1:0] mask);
    merge_lo = {old[LocalAddrBits-1:32], (old[31:0] & ~mask) | (data & mask)};
  endfunction

  function automatic logic [LocalAddrBits-1:0] merge_hi(
      logic [LocalAddrBits-1:0] old, logic [WordBits-1:0] data, logic [WordBits-1:0] mask);
    merge_hi = {HiBits'(merge(WordBits'(old[LocalAddrBits-1:32]), data, mask)), old[31:0]};
  endfunction

  function automatic logic [WordBits-1:0] merge(logic [WordBits-1:0] old, logic [WordBits-1:0] data,
                                                logic [WordBits-1:0] mask);
    merge = (old & ~mask) | (data & mask);
  endfunction

  assign rd_hit_o = offset_hit(rd_word_i);
  assign write_word = {wr_word_i, 2'b00};
  assign strobed = wr_data_i & wr_mask_i;

  // A stop or flush takes a register barrier slot of the stream. A CONTROL write asking for more
  // slots than are free is refused, so that the stream never waits for a slot on its bulk path.
  localparam int unsigned RegisterSlots = 2;
  localparam int unsigned SlotCountBits = 2;

  logic [SlotCountBits-1:0] slots_free_q;
  logic [SlotCountBits-1:0] slots_need;
  logic control_write;
  logic control_refused;

  assign control_write = (write_word == OffControl);
  assign slots_need = SlotCountBits'(strobed[CtlStop]) + SlotCountBits'(strobed[CtlFlush]);
  assign control_refused = control_write && (slots_need > slots_free_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_free_q <= SlotCountBits'(RegisterSlots);
    end else begin
      slots_free_q <= slots_free_q - ((wr_i && control_write && !control_refused) ? slots_need : '0) +
          reg_return_i;
    end
  end

  assign wr_hit_o = offset_hit(wr_word_i) && !control_refused;

  // staging copy and controls
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q        <= '0;
      ring_base_q  <= '0;
      ring_size_q  <= '0;
      post_count_q <= '0;
      ring_mask_q  <= '0;
      pair_base_q  <= '0;
      pair_size_q  <= '0;
      commit_q     <= 1'b0;
      arm_q        <= 1'b0;
      stop_q       <= 1'b0;
      flush_q      <= 1'b0;
    end else begin
      commit_q <= 1'b0;
      arm_q    <= 1'b0;
      stop_q   <= 1'b0;
      flush_q  <= 1'b0;
      if (wr_i) begin
        case (write_word)
          OffCfg: cfg_q <= merge(cfg_q, wr_data_i, wr_mask_i) & CfgMask;
          OffRingBaseLo: ring_base_q[31:0] <= merge(ring_base_q[31:0], wr_data_i, wr_mask_i);
          OffRingBaseHi:
          ring_base_q[LocalAddrBits-1:32] <= HiBits'(merge(
              WordBits'(ring_base_q[LocalAddrBits-1:32]), wr_data_i, wr_mask_i
          ));
          OffRingSizeLo: ring_size_q[31:0] <= merge(ring_size_q[31:0], wr_data_i, wr_mask_i);
          OffRingSizeHi:
          ring_size_q[LocalAddrBits-1:32] <= HiBits'(merge(
              WordBits'(ring_size_q[LocalAddrBits-1:32]), wr_data_i, wr_mask_i
          ));
          OffPostCount: post_count_q <= merge(post_count_q, wr_data_i, wr_mask_i);
          OffRingMask:
          ring_mask_q <= RingsMax'(merge(WordBits'(ring_mask_q), wr_data_i, wr_mask_i));
          OffCommit: commit_q <= strobed[0];
          OffControl: begin
            arm_q   <= strobed[CtlArm] && !control_refused;
            stop_q  <= strobed[CtlStop] && !control_refused;
            flush_q <= strobed[CtlFlush] && !control_refused;
          end
          default: ;
        endcase
        for (int unsigned m = 0; m < RingsMax; m++) begin
          if (write_word[OffsetBits-1:RingStrideBits] ==
              OffRingPairs[OffsetBits-1:RingStrideBits] + (OffsetBits - RingStrideBits)'(m)) begin
            case (write_word[RingStrideBits-1:2])
              RingBaseLo: pair_base_q[m] <= merge_lo(pair_base_q[m], wr_data_i, wr_mask_i);
              RingBaseHi: pair_base_q[m] <= merge_hi(pair_base_q[m], wr_data_i, wr_mask_i);
              RingSizeLo: pair_size_q[m] <= merge_lo(pair_size_q[m], wr_data_i, wr_mask_i);
              RingSizeHi: pair_size_q[m] <= merge_hi(pair_size_q[m], wr_data_i, wr_mask_i);
            endcase
          end
        end
      end
    end
  end

  // outcome of the last commit
  logic deciding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rejected_q <= 1'b0;
      reason_q   <= RejNone;
    end else if (commit_done_i) begin
      rejected_q <= (commit_reject_i != RejNone);
      reason_q   <= commit_reject_i;
    end
  end

  // a commit reads as pending from its write until admission has decided
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deciding_q <= 1'b0;
    end else if (commit_q) begin
      deciding_q <= 1'b1;
    end else if (commit_done_i) begin
      deciding_q <= 1'b0;
    end
  end

  assign commit_o = commit_q;
  assign arm_o = arm_q;
  assign stop_o = stop_q;
  assign flush_o = flush_q;

  // Without the ring set the one ring sits on the port of CFG[2:1] with the settings at 0x04 to
  // 0x10, and the pairs of the other ports are given as 0. With it, the pairs outside RING_MASK
  // are given as 0 too, so that an entry never carries settings of a ring it does not have.
  logic [MemPortBits-1:0] single_port;

  assign single_port = cfg_q[CfgMemPortLsb+:MemPortBits];

  always_comb begin
    commit_entry_o = '0;
    commit_entry_o.enable = cfg_q[CfgEnable];
    commit_entry_o.ring_set = cfg_q[CfgRingSet];
    commit_entry_o.pe_enable = cfg_q[CfgPeEnable];
    commit_entry_o.pe_port = cfg_q[CfgPePort];
    commit_entry_o.slots = cfg_q[CfgSlotsLsb+:SlotBits];
    commit_entry_o.post_count = post_count_q;
    for (int unsigned m = 0; m < RingsMax; m++) begin
      if (cfg_q[CfgRingSet]) begin
        commit_entry_o.ring_mask[m] = ring_mask_q[m];
        commit_entry_o.ring_base[m] = ring_mask_q[m] ? pair_base_q[m] : '0;
        commit_entry_o.ring_size[m] = ring_mask_q[m] ? pair_size_q[m] : '0;
      end else if (single_port == MemPortBits'(m)) begin
        commit_entry_o.ring_mask[m] = 1'b1;
        commit_entry_o.ring_base[m] = ring_base_q;
        commit_entry_o.ring_size[m] = ring_size_q;
      end
    end
  end

  // TRIG_ADDR and LAST_ADDR give the lowest-numbered ring of their mask
  logic [LocalAddrBits-1:0] trig_addr_first;
  logic [LocalAddrBits-1:0] last_addr_first;

  always_comb begin
    trig_addr_first = '0;
    last_addr_first = '0;
    for (int m = RingsMax - 1; m >= 0; m--) begin
      if (trig_rec_i.trig_rings[m]) trig_addr_first = trig_rec_i.trig_addr[m];
      if (trig_rec_i.last_rings[m]) last_addr_first = trig_rec_i.last_addr[m];
    end
  end

  // ring registers of the read offset
  logic [OffsetBits-1:0] read_word;
  logic [MemPortBits-1:0] read_ring;
  logic [WordBits-1:0] ring_read_data;
  logic [WordBits-1:0] ring_status;

  assign read_word = {rd_word_i, 2'b00};
  assign read_ring = read_word[RingStrideBits+:MemPortBits] -
      OffRingPairs[RingStrideBits+:MemPortBits];
  assign ring_status = WordBits'({
    trig_rec_i.last_rings, trig_rec_i.trig_rings, trig_rec_i.lost, rings_i
  });

  always_comb begin
    ring_read_data = '0;
    if (read_word >= OffRingRecords) begin
      case (read_word[RingStrideBits-1:2])
        RingTrigLo: ring_read_data = trig_rec_i.trig_addr[read_ring][31:0];
        RingTrigHi: ring_read_data = WordBits'(trig_rec_i.trig_addr[read_ring][LocalAddrBits-1:32]);
        RingLastLo: ring_read_data = trig_rec_i.last_addr[read_ring][31:0];
        RingLastHi: ring_read_data = WordBits'(trig_rec_i.last_addr[read_ring][LocalAddrBits-1:32]);
      endcase
    end else begin
      case (read_word[RingStrideBits-1:2])
        RingBaseLo: ring_read_data = pair_base_q[read_ring][31:0];
        RingBaseHi: ring_read_data = WordBits'(pair_base_q[read_ring][LocalAddrBits-1:32]);
        RingSizeLo: ring_read_data = pair_size_q[read_ring][31:0];
        RingSizeHi: ring_read_data = WordBits'(pair_size_q[read_ring][LocalAddrBits-1:32]);
      endcase
    end
  end

  // read data
  always_comb begin
    rd_data_o = '0;
    case ({
      rd_word_i, 2'b00
    })
      OffCfg: rd_data_o = cfg_q;
      OffRingBaseLo: rd_data_o = ring_base_q[31:0];
      OffRingBaseHi: rd_data_o = WordBits'(ring_base_q[LocalAddrBits-1:32]);
      OffRingSizeLo: rd_data_o = ring_size_q[31:0];
      OffRingSizeHi: rd_data_o = WordBits'(ring_size_q[LocalAddrBits-1:32]);
      OffPostCount: rd_data_o = post_count_q;
      OffCommitStatus: begin
        rd_data_o[0] = commit_busy_i || commit_q || deciding_q;
        rd_data_o[1] = rejected_q;
        rd_data_o[StatusRejectLsb+:$bits(crn_reject_e)] = reason_q;
      end
      OffStatus: rd_data_o = {27'b0, trig_rec_i.marked, trig_rec_i.done, state_i};
      OffTrigTsLo: rd_data_o = trig_rec_i.timestamp[31:0];
      OffTrigTsHi: rd_data_o = trig_rec_i.timestamp[63:32];
      OffTrigAddrLo: rd_data_o = trig_addr_first[31:0];
      OffTrigAddrHi: rd_data_o = WordBits'(trig_addr_first[LocalAddrBits-1:32]);
      OffLastAddrLo: rd_data_o = last_addr_first[31:0];
      OffLastAddrHi: rd_data_o = WordBits'(last_addr_first[LocalAddrBits-1:32]);
      OffGapCount: rd_data_o = trig_rec_i.gap_count;
      OffDropCount: rd_data_o = trig_rec_i.drop_count;
      OffAcceptedLo: rd_data_o = accepted_seq_i[31:0];
      OffAcceptedHi: rd_data_o = accepted_seq_i[63:32];
      OffDiscardCount: rd_data_o = stat_discard_i;
      OffRingMask: rd_data_o = WordBits'(ring_mask_q);
      OffRingStatus: rd_data_o = ring_status;
      default:
      rd_data_o = (read_word >= OffRingPairs && read_word <= OffLastRecord) ? ring_read_data : '0;
    endcase
  end

`ifndef SYNTHESIS
  initial begin
    assert (OffRingRecords[RingStrideBits+:MemPortBits] == OffRingPairs[RingStrideBits+:MemPortBits])
    else $fatal(1, "ring pairs and ring records must share their port numbering");
  end

  pulses_from_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (commit_o || arm_o || stop_o || flush_o) |-> $past(
      wr_i
  ));
  slots_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(slots_free_q) <= RegisterSlots);
  pulses_have_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_i && control_write && !control_refused |-> slots_need <= slots_free_q);
`endif

endmodule
