module crn_acq_in_segbuf #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    localparam int unsigned IssueBits = 5,
    localparam int unsigned BacklogBits = 9,
    localparam int unsigned PtrBits = $clog2(Cfg.seg_buf_beats) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                            wr_i,
    input  logic                            wr_first_i,
    input  logic [   crn_pkg::DataBits-1:0] wr_data_i,
    input  logic [crn_pkg::MemPortBits-1:0] wr_port_i,
    input  logic                            rollback_i,
    output logic                            space_o,

    input  logic                   issue_i,
    input  logic                   issue_drop_i,
    input  logic [  IssueBits-1:0] issue_beats_i,
    output logic [BacklogBits-1:0] backlog_o,

    output logic                            wdat_valid_o,
    output logic [   crn_pkg::DataBits-1:0] wdat_data_o,
    output logic                            wdat_last_o,
    output logic [crn_pkg::MemPortBits-1:0] wdat_port_o,
    input  logic                            wdat_ready_i,

    // processing reader, on the cycles the memory reader leaves
    output logic                         pe_free_o,
    input  logic                         pe_read_i,
    input  logic [PtrBits-2:0]           pe_addr_i,
    output logic [crn_pkg::DataBits-1:0] pe_data_o,
    output logic [PtrBits-1:0]           write_ptr_o,
    output logic [PtrBits-1:0]           read_ptr_o
);

  import crn_pkg::*;

  localparam int unsigned Beats = Cfg.seg_buf_beats;
  localparam int unsigned IndexBits = $clog2(Beats);
  localparam logic [PtrBits-1:0] Full = PtrBits'(Beats);

  // read latency hidden by a skid fifo, a read starting only when its beat has room
  localparam int unsigned SkidDepth = 3;
  localparam int unsigned SkidCountBits = $clog2(SkidDepth + 1);
  localparam int unsigned SkidWidth = DataBits + 2 + MemPortBits;

  // positions: write, issue, read (read frees the entry)
  logic [  PtrBits-1:0] write_ptr_q;
  logic [  PtrBits-1:0] issue_ptr_q;
  logic [  PtrBits-1:0] read_ptr_q;
  logic [  PtrBits-1:0] segment_ptr_q;
  logic [  PtrBits-1:0] occupancy;
  logic [IndexBits-1:0] issue_last;

  assign occupancy = write_ptr_q - read_ptr_q;
  assign space_o = (occupancy != Full);
  assign issue_last = issue_ptr_q[IndexBits-1:0] + IndexBits'(issue_beats_i) - 1'b1;

  logic [BacklogBits-1:0] backlog;

  assign backlog   = BacklogBits'(PtrBits'(write_ptr_q - issue_ptr_q));
  assign backlog_o = backlog;

  // per-beat memory port, burst end and drop, a dropped beat being issued alone
  logic [MemPortBits-1:0] beat_port_q[Beats];
  logic [Beats-1:0] beat_last_q;
  logic [Beats-1:0] beat_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_last_q <= '0;
      beat_drop_q <= '0;
    end else begin
      if (wr_i) begin
        beat_last_q[write_ptr_q[IndexBits-1:0]] <= 1'b0;
        beat_drop_q[write_ptr_q[IndexBits-1:0]] <= 1'b0;
      end
      if (issue_i) begin
        beat_last_q[issue_last] <= 1'b1;
        beat_drop_q[issue_last] <= issue_drop_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_i) begin
      beat_port_q[write_ptr_q[IndexBits-1:0]] <= wr_port_i;
    end
  end

  // reader
  logic read;
  logic read_pending_q;
  logic read_last_q;
  logic read_drop_q;
  logic [MemPortBits-1:0] read_port_q;
  logic [DataBits-1:0] read_data;
  logic [SkidCountBits-1:0] skid_count;
  logic skid_ready;
  logic skid_valid;
  logic skid_pop;
  logic skid_drop;

  assign read = (read_ptr_q != issue_ptr_q) && (32'(skid_count) + 32'(read_pending_q) < SkidDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      issue_ptr_q <= '0;
      read_ptr_q <= '0;
      segment_ptr_q <= '0;
      read_pending_q <= 1'b0;
      read_last_q <= 1'b0;
      read_drop_q <= 1'b0;
      read_port_q <= '0;
    end else begin
      if (rollback_i) begin
        write_ptr_q <= segment_ptr_q;
      end else if (wr_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (wr_first_i) begin
        segment_ptr_q <= write_ptr_q;
      end
      if (issue_i) begin
        issue_ptr_q <= issue_ptr_q + PtrBits'(issue_beats_i);
      end
      if (read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      read_pending_q <= read;
      if (read) begin
        read_last_q <= beat_last_q[read_ptr_q[IndexBits-1:0]];
        read_drop_q <= beat_drop_q[read_ptr_q[IndexBits-1:0]];
        read_port_q <= beat_port_q[read_ptr_q[IndexBits-1:0]];
      end
    end
  end

  crn_ram_1r1w #(
      .Depth(Beats),
      .Width(DataBits)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_i),
      .waddr_i(write_ptr_q[IndexBits-1:0]),
      .wdata_i(wr_data_i),
      .re_i   (read || pe_read_i),
      .raddr_i(read ? read_ptr_q[IndexBits-1:0] : pe_addr_i),
      .rdata_o(read_data)
  );

  assign pe_free_o = !read;
  assign pe_data_o = read_data;
  assign write_ptr_o = write_ptr_q;
  assign read_ptr_o = read_ptr_q;

  crn_fifo #(
      .Width(SkidWidth),
      .Depth(SkidDepth),
      .Ram  (1'b0)
  ) u_skid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(read_pending_q),
      .push_ready_o(skid_ready),
      .push_data_i ({read_data, read_drop_q, read_last_q, read_port_q}),
      .pop_valid_o (skid_valid),
      .pop_ready_i (skid_pop),
      .pop_data_o  ({wdat_data_o, skid_drop, wdat_last_o, wdat_port_o}),
      .count_o     (skid_count)
  );

  // dropped beats leave the skid fifo without being offered
  assign wdat_valid_o = skid_valid && !skid_drop;
  assign skid_pop = (skid_valid && skid_drop) || wdat_ready_i;

`ifndef SYNTHESIS
  occupancy_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy <= Full);
  write_needs_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_i |-> space_o);
  issue_behind_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      PtrBits'(issue_ptr_q - read_ptr_q) <= occupancy);
  issue_within_backlog :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i |-> issue_beats_i != '0 && BacklogBits'(issue_beats_i) <= backlog);
  drop_issued_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i && issue_drop_i |-> issue_beats_i == IssueBits'(1));
  rollback_not_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rollback_i |-> !wr_i && (PtrBits'(segment_ptr_q - read_ptr_q) >=
      PtrBits'(issue_ptr_q - read_ptr_q) + (issue_i ? PtrBits'(issue_beats_i) : '0)));
  pe_read_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pe_read_i |-> !read);
  pe_read_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pe_read_i && wr_i |-> pe_addr_i != write_ptr_q[IndexBits-1:0]);
  skid_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_pending_q |-> skid_ready);
  wdat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wdat_valid_o && !wdat_ready_i |=> wdat_valid_o && $stable(
      {wdat_data_o, wdat_last_o, wdat_port_o}
  ));
  ptrs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {wr_i, rollback_i, issue_i, wdat_ready_i}
  ));
`endif

endmodule
