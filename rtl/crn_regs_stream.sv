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
    input  logic [1:0] reg_return_i,

    input crn_stream_state_e               state_i,
    input crn_trig_rec_t                   trig_rec_i,
    input logic              [SeqBits-1:0] accepted_seq_i,
    input logic              [       31:0] stat_discard_i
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

  // CFG fields
  localparam int unsigned CfgEnable = 0;
  localparam int unsigned CfgMemPortLsb = 1;
  localparam int unsigned CfgPeEnable = 3;
  localparam int unsigned CfgPePort = 4;
  localparam int unsigned CfgSlotsLsb = 8;
  localparam int unsigned SlotBits = 5;
  localparam logic [WordBits-1:0] CfgMask = 32'h0000_1f1f;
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
  logic rejected_q;
  crn_reject_e reason_q;
  logic commit_q;
  logic arm_q;
  logic stop_q;
  logic flush_q;
  logic [OffsetBits-1:0] write_word;
  logic [WordBits-1:0] strobed;

  function automatic logic offset_hit(logic [WordIndexBits-1:0] word);
    offset_hit = ({word, 2'b00} <= OffDiscardCount);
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
          OffCommit: commit_q <= strobed[0];
          OffControl: begin
            arm_q   <= strobed[CtlArm] && !control_refused;
            stop_q  <= strobed[CtlStop] && !control_refused;
            flush_q <= strobed[CtlFlush] && !control_refused;
          end
          default: ;
        endcase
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

  always_comb begin
    commit_entry_o = '0;
    commit_entry_o.enable = cfg_q[CfgEnable];
    commit_entry_o.mem_port = cfg_q[CfgMemPortLsb+:MemPortBits];
    commit_entry_o.pe_enable = cfg_q[CfgPeEnable];
    commit_entry_o.pe_port = cfg_q[CfgPePort];
    commit_entry_o.slots = cfg_q[CfgSlotsLsb+:SlotBits];
    commit_entry_o.ring_base = ring_base_q;
    commit_entry_o.ring_size = ring_size_q;
    commit_entry_o.post_count = post_count_q;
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
      OffTrigAddrLo: rd_data_o = trig_rec_i.trig_addr[31:0];
      OffTrigAddrHi: rd_data_o = WordBits'(trig_rec_i.trig_addr[LocalAddrBits-1:32]);
      OffLastAddrLo: rd_data_o = trig_rec_i.last_addr[31:0];
      OffLastAddrHi: rd_data_o = WordBits'(trig_rec_i.last_addr[LocalAddrBits-1:32]);
      OffGapCount: rd_data_o = trig_rec_i.gap_count;
      OffDropCount: rd_data_o = trig_rec_i.drop_count;
      OffAcceptedLo: rd_data_o = accepted_seq_i[31:0];
      OffAcceptedHi: rd_data_o = accepted_seq_i[63:32];
      OffDiscardCount: rd_data_o = stat_discard_i;
      default: rd_data_o = '0;
    endcase
  end

`ifndef SYNTHESIS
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
