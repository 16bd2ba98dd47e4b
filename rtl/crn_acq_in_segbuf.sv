module crn_acq_in_segbuf #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    localparam int unsigned Rings = Cfg.mem_ports,
    localparam int unsigned IssueBits = 5,
    localparam int unsigned PtrBits = $clog2(Cfg.seg_buf_beats) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                         wr_i,
    input  logic                         wr_first_i,
    input  logic [crn_pkg::DataBits-1:0] wr_data_i,
    input  logic                         rollback_i,
    output logic                         space_o,
    output logic                         seg_room_o,
    output logic [          PtrBits-1:0] write_ptr_o,

    // every ring's issue and read positions
    input  logic [Rings-1:0]                issue_i,
    input  logic [Rings-1:0][IssueBits-1:0] issue_beats_i,
    input  logic [Rings-1:0]                take_i,
    input  logic [Rings-1:0][  PtrBits-1:0] take_ptr_i,
    input  logic [Rings-1:0]                hold_i,
    input  logic [Rings-1:0]                lost_i,
    output logic [Rings-1:0][  PtrBits-1:0] issue_ptr_o,
    output logic [Rings-1:0]                unread_o,
    output logic [Rings-1:0]                busy_o,

    output logic [Rings-1:0]                        wdat_valid_o,
    output logic [Rings-1:0][crn_pkg::DataBits-1:0] wdat_data_o,
    output logic [Rings-1:0]                        wdat_last_o,
    input  logic [Rings-1:0]                        wdat_ready_i,

    // processing reader, on the cycles the rings leave
    output logic                         pe_free_o,
    input  logic                         pe_read_i,
    input  logic [          PtrBits-2:0] pe_addr_i,
    output logic [crn_pkg::DataBits-1:0] pe_data_o
);

  import crn_pkg::*;

  localparam int unsigned Beats = Cfg.seg_buf_beats;
  localparam int unsigned IndexBits = $clog2(Beats);
  localparam logic [PtrBits-1:0] Full = PtrBits'(Beats);
  localparam int unsigned RoomBits = PtrBits + 1;

  // Two staging entries per ring hide the read latency, and a read starts only when its beat has
  // room. The other two let a ring read ahead while its bridge sends another stream's burst, so
  // the read port is not left idle while the rings of a stream catch up together.
  localparam int unsigned StageDepth = 4;
  localparam int unsigned StageCountBits = $clog2(StageDepth + 1);
  localparam int unsigned StageWidth = DataBits + 1;

  logic [PtrBits-1:0] write_ptr_q;
  logic [PtrBits-1:0] segment_ptr_q;
  logic [Rings-1:0][PtrBits-1:0] issue_ptr_q;
  logic [Rings-1:0][PtrBits-1:0] read_ptr_q;

  assign write_ptr_o = write_ptr_q;
  assign issue_ptr_o = issue_ptr_q;

  // A lost ring still sends the beats it issued, because its bridge takes and drops them before it
  // reports quiet, but it holds no entry: its beats may be written over, and it sends them without
  // reading the buffer, as filler, until it is added again.
  logic [Rings-1:0] gone_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gone_q <= '0;
    end else begin
      gone_q <= (gone_q | lost_i) & ~take_i;
    end
  end

  // The oldest position that a live ring still owes is the free position. A ring owes the beats
  // it has issued and not read, and every beat from its read position on while it holds entries.
  logic [Rings-1:0] owing;
  logic [Rings-1:0][PtrBits-1:0] age;
  logic [PtrBits-1:0] occupancy;

  always_comb begin
    occupancy = '0;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      unread_o[ring] = (read_ptr_q[ring] != issue_ptr_q[ring]);
      owing[ring] = (hold_i[ring] || unread_o[ring]) && !gone_q[ring] && !lost_i[ring];
      age[ring] = write_ptr_q - read_ptr_q[ring];
      if (owing[ring] && (age[ring] > occupancy)) begin
        occupancy = age[ring];
      end
    end
  end

  // The writer has space unless a live ring owes every entry. This is the occupancy compared with
  // a full buffer, taken per ring without the search for the oldest, because the processing
  // reader and the writer act on it in the same cycle.
  logic [Rings-1:0] owes_all;

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      owes_all[ring] = owing[ring] && (age[ring] == Full);
    end
  end

  assign space_o = (owes_all == '0);

  // The free space covers the rest of the segment being written. Each ring's distance is
  // compared on its own and the owing flags only mask the results, which is the same test as
  // with the occupancy, because the flags come late with the loss pulse.
  logic [PtrBits-1:0] seg_stored;
  logic [Rings-1:0] ring_room;

  assign seg_stored = write_ptr_q - segment_ptr_q;

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      ring_room[ring] = (RoomBits'(age[ring]) + RoomBits'(SegmentBeats)) <=
          (RoomBits'(Beats) + RoomBits'(seg_stored));
    end
  end

  assign seg_room_o = ((owing & ~ring_room) == '0);

  // burst ends of every ring, marked at the issue
  logic [Rings-1:0][Beats-1:0] last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        // the burst ends of beats a lost ring still sends survive the writes over them, from the
        // pulse on, because the pulse already frees its entries
        if (wr_i && !((gone_q[ring] || lost_i[ring]) && unread_o[ring])) begin
          last_q[ring][write_ptr_q[IndexBits-1:0]] <= 1'b0;
        end
        if (issue_i[ring]) begin
          last_q[ring][IndexBits'(issue_ptr_q[ring][IndexBits-1:0] +
                                  IndexBits'(issue_beats_i[ring]) - 1'b1)] <= 1'b1;
        end
      end
    end
  end

  // read port: oldest position first, round robin among equals, processing reader last
  logic [Rings-1:0] stage_pop;
  logic [Rings-1:0][StageCountBits-1:0] stage_count;
  logic [Rings-1:0] stage_ready;
  logic [Rings-1:0] pending_q;
  logic [Rings-1:0] want;
  logic [Rings-1:0] room;
  logic [Rings-1:0] fill;
  logic [Rings-1:0] fill_q;
  logic [Rings-1:0] tie;
  logic [Rings-1:0] grant;
  logic [PtrBits-1:0] best_age;
  logic [$clog2(Rings)-1:0] rr_q;
  logic read;
  logic [IndexBits-1:0] read_index;

  always_comb begin
    best_age = '0;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      stage_pop[ring] = wdat_valid_o[ring] && wdat_ready_i[ring];
      room[ring] = (32'(stage_count[ring]) + 32'(pending_q[ring]) - 32'(stage_pop[ring])) <
          StageDepth;
      want[ring] = unread_o[ring] && room[ring] && !gone_q[ring] && !lost_i[ring];
      fill[ring] = unread_o[ring] && room[ring] && (gone_q[ring] || lost_i[ring]);
      if (want[ring] && (age[ring] > best_age)) begin
        best_age = age[ring];
      end
    end
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      tie[ring] = want[ring] && (age[ring] == best_age);
    end
    grant = '0;
    for (int unsigned step = Rings; step > 0; step--) begin
      logic [$clog2(Rings)-1:0] ring;
      ring = rr_q + ($clog2(Rings))'(step - 1);
      if (tie[ring]) begin
        grant = '0;
        grant[ring] = 1'b1;
      end
    end
    read = (grant != '0);
    read_index = '0;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (grant[ring]) begin
        read_index = read_ptr_q[ring][IndexBits-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (grant[ring]) begin
          rr_q <= ($clog2(Rings))'(ring + 1);
        end
      end
    end
  end

  // positions: a ring moving to an entry that does not follow its issued beats has read them all
  logic [Rings-1:0][PtrBits-1:0] issue_next;
  logic [Rings-1:0] read_last_q;

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      issue_next[ring] = issue_ptr_q[ring] + (issue_i[ring] ? PtrBits'(issue_beats_i[ring]) : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      segment_ptr_q <= '0;
      issue_ptr_q <= '0;
      read_ptr_q <= '0;
      pending_q <= '0;
      fill_q <= '0;
      read_last_q <= '0;
    end else begin
      if (rollback_i) begin
        write_ptr_q <= segment_ptr_q;
      end else if (wr_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (wr_first_i) begin
        segment_ptr_q <= write_ptr_q;
      end
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        pending_q[ring] <= grant[ring] || fill[ring];
        fill_q[ring] <= fill[ring];
        if (grant[ring] || fill[ring]) begin
          read_last_q[ring] <= last_q[ring][read_ptr_q[ring][IndexBits-1:0]];
        end
        if (take_i[ring] && (take_ptr_i[ring] != issue_next[ring])) begin
          issue_ptr_q[ring] <= take_ptr_i[ring];
          read_ptr_q[ring]  <= take_ptr_i[ring];
        end else begin
          issue_ptr_q[ring] <= issue_next[ring];
          read_ptr_q[ring]  <= read_ptr_q[ring] + PtrBits'(grant[ring] || fill[ring]);
        end
      end
    end
  end

  logic [DataBits-1:0] read_data;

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
      .raddr_i(read ? read_index : pe_addr_i),
      .rdata_o(read_data)
  );

  assign pe_free_o = !read;
  assign pe_data_o = read_data;

  // staging of every ring; a lost ring's staged beats are thrown away
  for (genvar ring = 0; ring < Rings; ring++) begin : g_stage
    crn_fifo #(
        .Width(StageWidth),
        .Depth(StageDepth),
        .Ram  (1'b0)
    ) u_stage (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (1'b0),
        .push_valid_i(pending_q[ring]),
        .push_ready_o(stage_ready[ring]),
        .push_data_i ({fill_q[ring] ? '0 : read_data, read_last_q[ring]}),
        .pop_valid_o (wdat_valid_o[ring]),
        .pop_ready_i (wdat_ready_i[ring]),
        .pop_data_o  ({wdat_data_o[ring], wdat_last_o[ring]}),
        .count_o     (stage_count[ring])
    );

    assign busy_o[ring] = unread_o[ring] || pending_q[ring] || wdat_valid_o[ring];
  end

`ifndef SYNTHESIS
  occupancy_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy <= Full);
  space_when_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) space_o == (occupancy != Full));
  write_needs_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_i |-> space_o);
  room_of_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_room_o == ((RoomBits'(occupancy) + RoomBits'(SegmentBeats)) <=
                     (RoomBits'(Beats) + RoomBits'(seg_stored))));
  pe_read_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pe_read_i |-> !read);
  pe_read_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pe_read_i && wr_i |-> pe_addr_i != write_ptr_q[IndexBits-1:0]);
  one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));

  for (genvar ring = 0; ring < Rings; ring++) begin : g_ring_checks
    issue_behind_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        owing[ring] |-> PtrBits'(issue_ptr_q[ring] - read_ptr_q[ring]) <= age[ring]);
    issue_within_buffer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue_i[ring] |-> issue_beats_i[ring] != '0 &&
        PtrBits'(issue_beats_i[ring]) <= PtrBits'(write_ptr_q - issue_ptr_q[ring]));
    rollback_not_issued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rollback_i && owing[ring] |-> !wr_i &&
        PtrBits'(segment_ptr_q - read_ptr_q[ring]) >= PtrBits'(issue_next[ring] - read_ptr_q[ring]));
    jump_only_when_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        take_i[ring] && (take_ptr_i[ring] != issue_next[ring]) |->
        !unread_o[ring] && !issue_i[ring]);
    stage_has_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q[ring] |-> stage_ready[ring]);
    read_not_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant[ring] && wr_i |-> read_index != write_ptr_q[IndexBits-1:0]);
    wdat_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wdat_valid_o[ring] && !wdat_ready_i[ring] |=> wdat_valid_o[ring] &&
        $stable(
        {wdat_data_o[ring], wdat_last_o[ring]}
    ));
    ptrs_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        {issue_i[ring], take_i[ring], wdat_ready_i[ring]}
    ));
  end
`endif

endmodule
