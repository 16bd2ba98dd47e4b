module crn_regs_ports
  import crn_pkg::*;
#(
    localparam int unsigned OffsetBits = 12,
    localparam int unsigned WordBits = LiteDataBits,
    localparam int unsigned QuantumBits = 8,
    localparam int unsigned ContainResetBits = 16,
    localparam int unsigned BucketBits = 12,
    localparam int unsigned AcqBuckets = BucketSources - 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                  wr_i,
    input  logic [OffsetBits-1:0] wr_offset_i,
    input  logic [  WordBits-1:0] wr_data_i,
    input  logic [  WordBits-1:0] wr_mask_i,
    output logic                  wr_hit_o,
    input  logic [OffsetBits-1:0] rd_offset_i,
    output logic [  WordBits-1:0] rd_data_o,
    output logic                  rd_hit_o,

    output logic           [     QuantumBits-1:0]                 quantum_o,
    output logic           [ContainResetBits-1:0]                 contain_reset_o,
    output logic           [    ContainPorts-1:0]                 port_enable_o,
    output logic           [      AcqBuckets-1:0][BucketBits-1:0] bucket_acq_o,
    output crn_stat_snap_t                                        stats_snap_o
);

  // register offsets
  localparam logic [OffsetBits-1:0] OffQuantum = 12'h02c;
  localparam logic [OffsetBits-1:0] OffContainReset = 12'h030;
  localparam logic [OffsetBits-1:0] OffPortEnable = 12'h034;
  localparam logic [OffsetBits-1:0] OffStatsSnapshot = 12'h078;
  localparam logic [OffsetBits-1:0] OffBucketAcq = 12'h080;
  localparam logic [OffsetBits-1:0] OffBucketAcqLast = 12'h09c;

  // reset values
  localparam logic [QuantumBits-1:0] QuantumReset = 8'h10;
  localparam logic [ContainResetBits-1:0] ContainResetReset = 16'h0040;
  localparam logic [ContainPorts-1:0] PortEnableReset = '1;
  localparam logic [BucketBits-1:0] BucketReset = 12'h414;
  localparam int unsigned SnapClearBit = 8;

  function automatic logic [WordBits-1:0] merge(logic [WordBits-1:0] old, logic [WordBits-1:0] data,
                                                logic [WordBits-1:0] mask);
    merge = (old & ~mask) | (data & mask);
  endfunction

  function automatic logic is_bucket(logic [OffsetBits-1:0] offset);
    is_bucket = (offset >= OffBucketAcq) && (offset <= OffBucketAcqLast);
  endfunction

  logic [QuantumBits-1:0] quantum_q;
  logic [ContainResetBits-1:0] contain_reset_q;
  logic [ContainPorts-1:0] port_enable_q;
  logic [AcqBuckets-1:0][BucketBits-1:0] bucket_q;
  crn_stat_snap_t snap_q;
  logic [2:0] wr_bucket;
  logic [2:0] rd_bucket;
  logic [StatGroups-1:0] snap_groups;

  assign wr_bucket = wr_offset_i[4:2];
  assign rd_bucket = rd_offset_i[4:2];

  // read side
  always_comb begin
    rd_hit_o  = 1'b1;
    rd_data_o = '0;
    case (rd_offset_i)
      OffQuantum: rd_data_o = WordBits'(quantum_q);
      OffContainReset: rd_data_o = WordBits'(contain_reset_q);
      OffPortEnable: rd_data_o = WordBits'(port_enable_q);
      OffStatsSnapshot: rd_data_o = '0;
      default: begin
        rd_hit_o  = is_bucket(rd_offset_i);
        rd_data_o = rd_hit_o ? WordBits'(bucket_q[rd_bucket]) : '0;
      end
    endcase
  end

  always_comb begin
    case (wr_offset_i)
      OffQuantum, OffContainReset, OffPortEnable, OffStatsSnapshot: wr_hit_o = 1'b1;
      default: wr_hit_o = is_bucket(wr_offset_i);
    endcase
  end

  // settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quantum_q       <= QuantumReset;
      contain_reset_q <= ContainResetReset;
      port_enable_q   <= PortEnableReset;
      bucket_q        <= {AcqBuckets{BucketReset}};
    end else if (wr_i) begin
      case (wr_offset_i)
        OffQuantum: quantum_q <= QuantumBits'(merge(WordBits'(quantum_q), wr_data_i, wr_mask_i));
        OffContainReset:
        contain_reset_q <= ContainResetBits'(merge(
            WordBits'(contain_reset_q), wr_data_i, wr_mask_i
        ));
        OffPortEnable:
        port_enable_q <= ContainPorts'(merge(WordBits'(port_enable_q), wr_data_i, wr_mask_i));
        default: begin
          if (is_bucket(wr_offset_i)) begin
            bucket_q[wr_bucket] <=
                BucketBits'(merge(WordBits'(bucket_q[wr_bucket]), wr_data_i, wr_mask_i));
          end
        end
      endcase
    end
  end

  // snapshot request, only for strobed group bits
  assign snap_groups = wr_data_i[StatGroups-1:0] & wr_mask_i[StatGroups-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q <= '0;
    end else begin
      snap_q <= '0;
      if (wr_i && (wr_offset_i == OffStatsSnapshot) && (snap_groups != '0)) begin
        snap_q.valid  <= 1'b1;
        snap_q.groups <= snap_groups;
        snap_q.clear  <= wr_data_i[SnapClearBit] && wr_mask_i[SnapClearBit];
      end
    end
  end

  assign quantum_o = quantum_q;
  assign contain_reset_o = contain_reset_q;
  assign port_enable_o = port_enable_q;
  assign bucket_acq_o = bucket_q;
  assign stats_snap_o = snap_q;

`ifndef SYNTHESIS
  snapshot_has_groups :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stats_snap_o.valid |->
      stats_snap_o.groups != '0);
  snapshot_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stats_snap_o.valid |=> !stats_snap_o.valid);
`endif

endmodule
