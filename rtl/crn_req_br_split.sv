module crn_req_br_split #(
    parameter int unsigned IdBits = crn_pkg::SubIdBits,
    localparam int unsigned AddrBits = crn_pkg::AddrBits,
    localparam int unsigned LocalAddrBits = crn_pkg::LocalAddrBits,
    localparam int unsigned PortBits = crn_pkg::MemPortBits,
    localparam int unsigned LenBits = crn_pkg::BurstLenBits,
    localparam int unsigned PageBits = AddrBits - crn_pkg::InterleaveBit,
    localparam int unsigned XferBits = 9,
    localparam int unsigned ShiftBits = 3,
    localparam int unsigned PartBits = 3
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  logic                     ax_valid_i,
    output logic                     ax_ready_o,
    input  logic [       IdBits-1:0] ax_id_i,
    input  logic [     AddrBits-1:0] ax_addr_i,
    input  logic [              7:0] ax_len_i,
    input  logic [              2:0] ax_size_i,
    input  logic [              1:0] ax_burst_i,
    input  logic [       PageBits:0] mem_top_pages_i,
    output logic                     chunk_valid_o,
    input  logic                     chunk_ready_i,
    output logic [       IdBits-1:0] chunk_id_o,
    output logic [     PortBits-1:0] chunk_port_o,
    output logic [LocalAddrBits-1:0] chunk_addr_o,
    output logic [      LenBits-1:0] chunk_len_o,
    output logic [     XferBits-1:0] chunk_first_o,
    output logic [    ShiftBits-1:0] chunk_shift_o,
    output logic [     XferBits-1:0] chunk_count_o,
    output logic                     chunk_head_o,
    output logic                     chunk_last_o,
    output logic [     PartBits-1:0] chunk_parts_o,
    output logic [              1:0] chunk_err_o,
    output logic                     idle_o
);

  import crn_pkg::*;

  localparam int unsigned BeatOffBits = $clog2(BeatBytes);
  localparam int unsigned PageBeatBits = InterleaveBit - BeatOffBits;
  localparam int unsigned PageBytes = 1 << InterleaveBit;
  localparam int unsigned TotalBits = 16;
  localparam int unsigned SpanBits = 11;
  localparam int unsigned SegBeatBits = PageBeatBits + 1;
  localparam int unsigned WrapOffBits = 10;
  localparam logic [2:0] MaxSize = 3'(BeatOffBits);
  localparam logic [SegBeatBits-1:0] MaxChunkBeats = SegBeatBits'(MaxBurstBeats);

  typedef struct packed {
    logic [IdBits-1:0] id;
    logic [AddrBits-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } ax_t;

  // one linear run of memory beats inside a page
  typedef struct packed {
    logic [PageBeatBits-1:0] beat;
    logic [SegBeatBits-1:0] beats;
    logic [XferBits-1:0] count;
    logic [XferBits-1:0] first;
  } seg_t;

  ax_t  ax_in;
  ax_t  ax;
  logic ax_valid;
  logic ax_pop;

  // request queue
  assign ax_in = '{
          id: ax_id_i,
          addr: ax_addr_i,
          len: ax_len_i,
          size: ax_size_i,
          burst: ax_burst_i
      };

  // ready rises on the first clock edge after reset
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else if (clear_i) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  logic ax_push_ready;
  logic [1:0] ax_count;

  crn_fifo #(
      .Width($bits(ax_t)),
      .Depth(2)
  ) u_ax_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(ax_valid_i && running_q),
      .push_ready_o(ax_push_ready),
      .push_data_i (ax_in),
      .pop_valid_o (ax_valid),
      .pop_ready_i (ax_pop),
      .pop_data_o  (ax),
      .count_o     (ax_count)
  );

  assign ax_ready_o = running_q && ax_push_ready;

  // decode
  logic [5:0] size_mask;
  logic [TotalBits-1:0] total_bytes;
  logic [InterleaveBit-1:0] aligned_low;
  logic [TotalBits-1:0] incr_end;
  logic wrap_len_ok;
  logic protocol_error;
  logic beyond_top;
  logic [1:0] err;
  logic [ShiftBits-1:0] shift;
  logic [XferBits-1:0] xfers;
  logic [XferBits-1:0] full_first;
  logic [InterleaveBit-1:0] incr_last_byte;
  logic [6:0] incr_room;
  logic [6:0] wrap_room;
  logic [WrapOffBits-1:0] wrap_mask;
  logic [WrapOffBits-1:0] wrap_off;
  logic wrap_multi;
  logic [InterleaveBit-1:0] wrap_base;
  seg_t seg1;
  seg_t seg2;
  logic seg2_valid;
  logic [PartBits-1:0] parts;

  assign size_mask = 6'((7'd1 << ax.size) - 7'd1);
  assign total_bytes = (TotalBits'(ax.len) + 1'b1) << ax.size;
  assign aligned_low = ax.addr[InterleaveBit-1:0] & ~InterleaveBit'(size_mask);
  assign incr_end = TotalBits'(aligned_low) + total_bytes;
  assign incr_last_byte = InterleaveBit'(incr_end - 1'b1);
  assign incr_room = 7'(BeatBytes) - {1'b0, aligned_low[5:0]};
  assign wrap_room = 7'(BeatBytes) - {1'b0, ax.addr[5:0]};
  assign wrap_len_ok = (ax.len == 8'd1) || (ax.len == 8'd3) || (ax.len == 8'd7) || (ax.len == 8'd15);
  assign shift = ShiftBits'(MaxSize - ax.size);
  assign xfers = XferBits'(ax.len) + 1'b1;
  assign full_first = XferBits'(1) << shift;
  assign wrap_mask = WrapOffBits'(total_bytes - 1'b1);
  assign wrap_off = ax.addr[WrapOffBits-1:0] & wrap_mask;
  assign wrap_multi = total_bytes > TotalBits'(BeatBytes);
  assign wrap_base = ax.addr[InterleaveBit-1:0] & ~InterleaveBit'(wrap_mask);

  always_comb begin
    protocol_error = 1'b0;
    if (ax.size > MaxSize || ax.burst == 2'b11) begin
      protocol_error = 1'b1;
    end else if (ax.burst == BurstWrap) begin
      protocol_error = !wrap_len_ok || ((ax.addr[5:0] & size_mask) != '0);
    end else if (ax.burst == BurstIncr) begin
      protocol_error = incr_end > TotalBits'(PageBytes);
    end
  end

  assign beyond_top = {1'b0, ax.addr[AddrBits-1:InterleaveBit]} >= mem_top_pages_i;
  assign err = protocol_error ? RespSlverr : beyond_top ? RespDecerr : RespOkay;

  // runs of beats for each burst type
  always_comb begin
    seg1 = '{
        beat: ax.addr[InterleaveBit-1:BeatOffBits],
        beats: SegBeatBits'(1),
        count: xfers,
        first: xfers
    };
    seg2 = '{beat: '0, beats: '0, count: '0, first: full_first};
    seg2_valid = 1'b0;
    parts = PartBits'(1);
    if (err == RespOkay && ax.burst == BurstIncr) begin
      seg1.beats = SegBeatBits'(incr_last_byte[InterleaveBit-1:BeatOffBits]) -
          SegBeatBits'(ax.addr[InterleaveBit-1:BeatOffBits]) + 1'b1;
      seg1.first = XferBits'(incr_room >> ax.size);
      parts = PartBits'((seg1.beats + SegBeatBits'(MaxBurstBeats - 1)) >> LenBits);
    end else if (err == RespOkay && ax.burst == BurstWrap && wrap_multi) begin
      seg1.beats = SegBeatBits'((total_bytes >> BeatOffBits) - TotalBits'(wrap_off >> BeatOffBits));
      seg1.count = XferBits'((total_bytes - TotalBits'(wrap_off)) >> ax.size);
      seg1.first = XferBits'(wrap_room >> ax.size);
      seg2.beat = wrap_base[InterleaveBit-1:BeatOffBits];
      seg2.beats = SegBeatBits'((wrap_off + WrapOffBits'(BeatBytes - 1)) >> BeatOffBits);
      seg2.count = XferBits'(wrap_off >> ax.size);
      seg2_valid = wrap_off != '0;
      parts = seg2_valid ? PartBits'(2) : PartBits'(1);
    end
  end

  // chunk generator state
  logic gen_valid_q;
  logic [IdBits-1:0] gen_id_q;
  logic [PageBits-1:0] gen_page_q;
  seg_t gen_seg_q;
  seg_t gen_seg2_q;
  logic gen_seg2_valid_q;
  logic [ShiftBits-1:0] gen_shift_q;
  logic [1:0] gen_err_q;
  logic gen_head_q;
  logic [PartBits-1:0] gen_parts_q;

  logic [SegBeatBits-1:0] chunk_beats;
  logic [SpanBits-1:0] span;
  logic [XferBits-1:0] chunk_count;
  logic seg_end;
  logic gen_final;
  logic gen_fire;
  logic gen_load;

  assign chunk_beats = (gen_seg_q.beats > MaxChunkBeats) ? MaxChunkBeats : gen_seg_q.beats;
  assign span = SpanBits'(gen_seg_q.first) + (SpanBits'(chunk_beats - 1'b1) << gen_shift_q);
  assign chunk_count = (span >= SpanBits'(gen_seg_q.count)) ? gen_seg_q.count : XferBits'(span);
  assign seg_end = gen_seg_q.beats <= MaxChunkBeats;
  assign gen_final = seg_end && !gen_seg2_valid_q;

  assign gen_fire = gen_valid_q && (!chunk_valid_o || chunk_ready_i);
  assign gen_load = ax_valid && (!gen_valid_q || (gen_fire && gen_final));
  assign ax_pop = gen_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_valid_q      <= 1'b0;
      gen_id_q         <= '0;
      gen_page_q       <= '0;
      gen_seg_q        <= '0;
      gen_seg2_q       <= '0;
      gen_seg2_valid_q <= 1'b0;
      gen_shift_q      <= '0;
      gen_err_q        <= RespOkay;
      gen_head_q       <= 1'b0;
      gen_parts_q      <= '0;
    end else if (clear_i) begin
      gen_valid_q      <= 1'b0;
      gen_id_q         <= '0;
      gen_page_q       <= '0;
      gen_seg_q        <= '0;
      gen_seg2_q       <= '0;
      gen_seg2_valid_q <= 1'b0;
      gen_shift_q      <= '0;
      gen_err_q        <= RespOkay;
      gen_head_q       <= 1'b0;
      gen_parts_q      <= '0;
    end else if (gen_load) begin
      gen_valid_q      <= 1'b1;
      gen_id_q         <= ax.id;
      gen_page_q       <= ax.addr[AddrBits-1:InterleaveBit];
      gen_seg_q        <= seg1;
      gen_seg2_q       <= seg2;
      gen_seg2_valid_q <= seg2_valid;
      gen_shift_q      <= shift;
      gen_err_q        <= err;
      gen_head_q       <= 1'b1;
      gen_parts_q      <= parts;
    end else if (gen_fire) begin
      gen_head_q <= 1'b0;
      if (gen_final) begin
        gen_valid_q <= 1'b0;
      end else if (seg_end) begin
        gen_seg_q        <= gen_seg2_q;
        gen_seg2_valid_q <= 1'b0;
      end else begin
        gen_seg_q.beat  <= gen_seg_q.beat + PageBeatBits'(chunk_beats);
        gen_seg_q.beats <= gen_seg_q.beats - chunk_beats;
        gen_seg_q.count <= gen_seg_q.count - chunk_count;
        gen_seg_q.first <= XferBits'(1) << gen_shift_q;
      end
    end
  end

  // chunk register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_o <= 1'b0;
      chunk_id_o    <= '0;
      chunk_port_o  <= '0;
      chunk_addr_o  <= '0;
      chunk_len_o   <= '0;
      chunk_first_o <= '0;
      chunk_shift_o <= '0;
      chunk_count_o <= '0;
      chunk_head_o  <= 1'b0;
      chunk_last_o  <= 1'b0;
      chunk_parts_o <= '0;
      chunk_err_o   <= RespOkay;
    end else if (clear_i) begin
      chunk_valid_o <= 1'b0;
      chunk_id_o    <= '0;
      chunk_port_o  <= '0;
      chunk_addr_o  <= '0;
      chunk_len_o   <= '0;
      chunk_first_o <= '0;
      chunk_shift_o <= '0;
      chunk_count_o <= '0;
      chunk_head_o  <= 1'b0;
      chunk_last_o  <= 1'b0;
      chunk_parts_o <= '0;
      chunk_err_o   <= RespOkay;
    end else if (gen_fire) begin
      chunk_valid_o <= 1'b1;
      chunk_id_o    <= gen_id_q;
      chunk_port_o  <= gen_page_q[PortBits-1:0];
      chunk_addr_o  <= {gen_page_q[PageBits-1:PortBits], gen_seg_q.beat, BeatOffBits'(0)};
      chunk_len_o   <= LenBits'(chunk_beats - 1'b1);
      chunk_first_o <= gen_seg_q.first;
      chunk_shift_o <= gen_shift_q;
      chunk_count_o <= chunk_count;
      chunk_head_o  <= gen_head_q;
      chunk_last_o  <= gen_final;
      chunk_parts_o <= gen_parts_q;
      chunk_err_o   <= gen_err_q;
    end else if (chunk_ready_i) begin
      chunk_valid_o <= 1'b0;
    end
  end

  assign idle_o = !ax_valid && !gen_valid_q && !chunk_valid_o;

  logic unused_bits;
  assign unused_bits = ^{ax_count, incr_last_byte[BeatOffBits-1:0], wrap_base[BeatOffBits-1:0]};

`ifndef SYNTHESIS
  chunk_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      chunk_valid_o && !chunk_ready_i |=> chunk_valid_o && $stable(
      {chunk_id_o, chunk_addr_o, chunk_len_o, chunk_count_o, chunk_last_o}
  ));
  chunk_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      gen_fire |-> chunk_beats != '0 && chunk_count != '0);
  chunk_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      gen_fire && gen_err_q == RespOkay |->
      32'(gen_seg_q.beat) + 32'(chunk_beats) <= 32'(1 << PageBeatBits));
  last_chunk_drains_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      gen_fire && gen_final |-> chunk_count == gen_seg_q.count);
  error_is_one_chunk :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      gen_fire && gen_err_q != RespOkay |-> gen_final && gen_head_q);
`endif

endmodule
