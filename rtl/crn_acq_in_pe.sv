module crn_acq_in_pe #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    localparam int unsigned PtrBits = $clog2(Cfg.seg_buf_beats) + 1,
    localparam int unsigned LenBits = 5,
    localparam int unsigned BacklogBits = crn_pkg::crn_backlog_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // configuration in force from each hand-over
    input logic copy_i,
    input logic copy_port_i,
    input logic apply_i,

    // segments as the stream stores, drops and closes them
    input logic                            admit_i,
    input logic                            drop_i,
    input logic                            cut_i,
    input logic                            close_i,
    input logic [crn_pkg::PayloadBits-1:0] seq_i,

    // segment buffer read port, on the cycles the memory reader leaves
    input  logic                         free_i,
    output logic                         read_o,
    output logic [          PtrBits-2:0] addr_o,
    input  logic [crn_pkg::DataBits-1:0] data_i,
    input  logic [          PtrBits-1:0] write_ptr_i,
    input  logic                         space_i,

    // packets to the processing egress
    output logic                         pkt_ready_o,
    output logic                         pkt_port_o,
    output logic [          LenBits-1:0] pkt_len_o,
    output logic [      BacklogBits-1:0] backlog_o,
    input  logic                         pkt_grant_i,
    output logic                         beat_valid_o,
    output logic [crn_pkg::DataBits-1:0] beat_data_o,
    input  logic                         beat_pop_i,
    output logic                         abort_o,

    // gap events, one per engine
    output logic [Cfg.pe_ports-1:0]                           gap_valid_o,
    output logic [Cfg.pe_ports-1:0][crn_pkg::PayloadBits-1:0] gap_seq_o,
    input  logic [Cfg.pe_ports-1:0]                           gap_ready_i,

    input  logic                    stop_i,
    input  logic [Cfg.pe_ports-1:0] fence_i,
    output logic [Cfg.pe_ports-1:0] busy_o
);

  import crn_pkg::*;

  localparam int unsigned Depth = 8;
  localparam int unsigned SlotBits = $clog2(Depth);
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned IndexBits = PtrBits - 1;
  localparam logic [PtrBits-1:0] Full = PtrBits'(Cfg.seg_buf_beats);
  localparam int unsigned BufDepth = 32;
  localparam int unsigned BufCountBits = $clog2(BufDepth + 1);

  // segments and dropped runs in ring order, the tail stays open while its segment is stored
  typedef struct packed {
    logic gap;
    logic copy;
    logic port;
    logic [PayloadBits-1:0] seq;
    logic [PtrBits-1:0] ptr;
  } record_t;

  record_t records_q[Depth];
  logic [SlotBits-1:0] head_q;
  logic [CountBits-1:0] count_q;
  logic tail_closed_q;
  logic copy_q;
  logic port_q;

  logic [SlotBits-1:0] tail;
  logic [SlotBits-1:0] next_slot;
  logic [SlotBits-1:0] head_next;
  record_t head;
  logic empty;
  logic head_is_tail;
  logic head_complete;
  logic [PtrBits-1:0] head_end;

  assign empty = (count_q == '0);
  assign tail = head_q + SlotBits'(count_q - 1'b1);
  assign next_slot = head_q + SlotBits'(count_q);
  assign head_next = head_q + 1'b1;
  assign head = records_q[head_q];
  assign head_is_tail = (count_q == CountBits'(1));
  assign head_complete = !head_is_tail || tail_closed_q;
  assign head_end = head_is_tail ? write_ptr_i : records_q[head_next].ptr;

  // copy setting in force, taken with each hand-over
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= 1'b0;
      port_q <= 1'b0;
    end else if (apply_i) begin
      copy_q <= copy_i;
      port_q <= copy_port_i;
    end
  end

  // read position, start of the oldest beat not yet delivered, and the packet granted
  logic [PtrBits-1:0] rd_ptr_q;
  logic [PtrBits-1:0] done_ptr_q;
  logic granted_q;
  logic [LenBits-1:0] pkt_left_q;
  logic [LenBits-1:0] pkt_len_q;
  logic pending_q;
  logic [Cfg.pe_ports-1:0] gap_valid_q;
  logic [Cfg.pe_ports-1:0][PayloadBits-1:0] gap_seq_q;

  logic head_data;
  logic head_fenced;
  logic overwrite;
  logic queue_full;
  logic abandon;
  logic drain;
  logic skip;
  logic pop;
  logic gap_lost;
  logic gap_add;
  logic [PayloadBits-1:0] gap_add_seq;
  logic [PtrBits-1:0] to_read;
  logic [PtrBits-1:0] to_send;
  logic [PtrBits-1:0] staged;
  logic [LenBits-1:0] next_len;
  logic pkt_done;
  logic [BufCountBits-1:0] buf_count;
  logic buf_ready;

  // reads may run on into the next segment when it is a whole copied one
  logic [SlotBits-1:0] after_next;
  logic next_data;
  logic [PtrBits-1:0] next_end;
  logic [PtrBits-1:0] fetch_end;

  assign after_next = head_q + SlotBits'(2);
  assign next_data = (count_q >= CountBits'(2)) && !records_q[head_next].gap &&
      records_q[head_next].copy &&
      ((count_q != CountBits'(2)) || tail_closed_q);
  assign next_end = (count_q == CountBits'(2)) ? write_ptr_i : records_q[after_next].ptr;
  assign fetch_end = next_data ? next_end : head_end;

  // the writer's next beat takes the entry of the oldest beat not yet delivered
  assign overwrite = (write_ptr_i == PtrBits'(done_ptr_q + Full)) && space_i;
  assign queue_full = (count_q == CountBits'(Depth));
  assign head_data = !empty && !head.gap && head.copy && head_complete;
  assign head_fenced = fence_i[head.port];
  assign to_read = PtrBits'(fetch_end - rd_ptr_q);
  assign to_send = PtrBits'(head_end - done_ptr_q);
  assign staged = PtrBits'(rd_ptr_q - done_ptr_q);
  assign next_len = (to_send > PtrBits'(MaxBurstBeats)) ? LenBits'(MaxBurstBeats) :
      LenBits'(to_send);

  // head handling: dropped runs and uncopied segments pass, copies are sent or abandoned
  assign abandon = head_data && (to_send != '0) &&
      (overwrite || queue_full || head_fenced || stop_i);
  assign drain = head_data && (to_send == '0);
  assign skip = !empty && (head.gap || (!head.copy && head_complete));
  assign pop = abandon || drain || skip;

  // A packet that completes as its segment is abandoned is delivered, and the run starts after
  // it. The event is formed for both outcomes of the beat now on the link, and the pop only
  // selects one, because the pop comes late from the processing egress.
  logic [PtrBits-1:0] done_after;
  logic gap_add_held;
  logic gap_add_done;
  logic [PayloadBits-1:0] gap_seq_held;
  logic [PayloadBits-1:0] gap_seq_done;

  assign done_after = done_ptr_q + PtrBits'(pkt_len_q);
  assign gap_lost = skip && head.gap && head.copy;
  assign gap_add_held = (gap_lost || (abandon && (done_ptr_q != head_end))) && !head_fenced;
  assign gap_add_done = (gap_lost || (abandon && (done_after != head_end))) && !head_fenced;
  assign gap_seq_held = head.gap ? head.seq :
      head.seq + PayloadBits'(PtrBits'(done_ptr_q - head.ptr));
  assign gap_seq_done = head.gap ? head.seq :
      head.seq + PayloadBits'(PtrBits'(done_after - head.ptr));
  assign gap_add = pkt_done ? gap_add_done : gap_add_held;
  assign gap_add_seq = pkt_done ? gap_seq_done : gap_seq_held;

  // a packet is offered once all its beats are read, and waits while a gap event waits
  assign pkt_ready_o = head_data && (to_send != '0) && !abandon && !granted_q &&
      !gap_valid_q[head.port] && !head_fenced && (staged >= PtrBits'(next_len));
  assign pkt_port_o = head.port;
  assign pkt_len_o = next_len;
  assign backlog_o = BacklogBits'(PtrBits'(write_ptr_i - done_ptr_q));

  // reads run ahead of the packets, within the head segment
  assign read_o = head_data && (to_read != '0) && free_i && !abandon && !head_fenced &&
      ((32'(buf_count) + 32'(pending_q)) < BufDepth);
  assign addr_o = rd_ptr_q[IndexBits-1:0];
  assign abort_o = abandon && granted_q && !pkt_done;
  assign pkt_done = beat_pop_i && (pkt_left_q == LenBits'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q   <= '0;
      done_ptr_q <= '0;
      granted_q  <= 1'b0;
      pkt_left_q <= '0;
      pkt_len_q  <= '0;
      pending_q  <= 1'b0;
    end else begin
      pending_q <= read_o;
      if (abandon || skip) begin
        rd_ptr_q   <= head_end;
        done_ptr_q <= head_end;
      end else if (drain) begin
        done_ptr_q <= head_end;
        if (read_o) begin
          rd_ptr_q <= rd_ptr_q + 1'b1;
        end
      end else begin
        if (read_o) begin
          rd_ptr_q <= rd_ptr_q + 1'b1;
        end
        if (pkt_done) begin
          done_ptr_q <= done_after;
        end
      end
      if (abandon) begin
        granted_q <= 1'b0;
      end else if (pkt_grant_i) begin
        granted_q  <= 1'b1;
        pkt_left_q <= pkt_len_o;
        pkt_len_q  <= pkt_len_o;
      end else if (beat_pop_i) begin
        granted_q  <= !pkt_done;
        pkt_left_q <= pkt_left_q - 1'b1;
      end
    end
  end

  crn_fifo #(
      .Width(DataBits),
      .Depth(BufDepth),
      .Ram  (1'b1)
  ) u_beats (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (abandon),
      .push_valid_i(pending_q),
      .push_ready_o(buf_ready),
      .push_data_i (data_i),
      .pop_valid_o (beat_valid_o),
      .pop_ready_i (beat_pop_i),
      .pop_data_o  (beat_data_o),
      .count_o     (buf_count)
  );

  // one waiting gap event per engine; later losses for that engine join it until it is sent
  logic [Cfg.pe_ports-1:0] gap_take;
  logic [Cfg.pe_ports-1:0] gap_start;

  for (genvar q = 0; q < Cfg.pe_ports; q++) begin : gen_gap
    assign gap_take[q] = gap_valid_q[q] && gap_ready_i[q];
    assign gap_start[q] = gap_add && (head.port == 1'(q)) && (!gap_valid_q[q] || gap_take[q]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gap_valid_q[q] <= 1'b0;
        gap_seq_q[q]   <= '0;
      end else if (gap_start[q]) begin
        gap_valid_q[q] <= 1'b1;
        gap_seq_q[q]   <= gap_add_seq;
      end else if (gap_take[q] || fence_i[q]) begin
        gap_valid_q[q] <= 1'b0;
      end
    end

    assign gap_valid_o[q] = gap_valid_q[q] && !fence_i[q];
    assign gap_seq_o[q]   = gap_seq_q[q];
  end

  // record queue
  logic push;
  logic merge;

  assign push = admit_i || (drop_i && !merge);
  assign merge = drop_i && (count_q >= CountBits'(2)) && records_q[tail].gap &&
      (records_q[tail].copy == copy_q) && (records_q[tail].port == port_q);

  // slots that hold a record
  logic [Depth-1:0] slot_held;

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      slot_held[slot] = CountBits'(SlotBits'(slot - 32'(head_q))) < count_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      count_q <= '0;
      tail_closed_q <= 1'b0;
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        records_q[slot] <= '0;
      end
    end else begin
      count_q <= count_q + CountBits'(push) - CountBits'(pop);
      if (pop) begin
        head_q <= head_next;
      end
      if (push) begin
        tail_closed_q <= 1'b0;
      end else if (close_i) begin
        tail_closed_q <= 1'b1;
      end
      if (push) begin
        records_q[next_slot] <= '{
            gap: drop_i,
            copy: copy_q,
            port: port_q,
            seq: seq_i,
            ptr: write_ptr_i
        };
      end else if (cut_i) begin
        records_q[tail].gap <= 1'b1;
      end
      // A copy to a fenced engine is dropped from every record held, the open one included, so
      // that a segment still being stored at the fence is not sent or reported after the clear.
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        if (slot_held[slot] && records_q[slot].copy && fence_i[records_q[slot].port] &&
            !(push && (SlotBits'(slot) == next_slot))) begin
          records_q[slot].copy <= 1'b0;
        end
      end
    end
  end

  // ports this reader still holds work for
  always_comb begin
    busy_o = '0;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (slot_held[slot] && records_q[slot].copy) begin
        busy_o[records_q[slot].port] = 1'b1;
      end
    end
    if (granted_q && !empty) begin
      busy_o[head.port] = 1'b1;
    end
    // a stopped port's waiting gap events do not hold its contexts, they are sent later
    if (!stop_i) begin
      busy_o |= gap_valid_q;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.pe_ports == 2)
    else $fatal(1, "processing reader built for two processing ports");
  end

  count_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountBits'(Depth));
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && queue_full |-> pop);
  events_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {admit_i, drop_i, cut_i, close_i}
  ));
  cut_open_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_i |-> !empty && !records_q[tail].gap && !tail_closed_q);
  reader_in_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_data |-> PtrBits'(done_ptr_q - head.ptr) <= PtrBits'(rd_ptr_q - head.ptr) &&
      PtrBits'(rd_ptr_q - head.ptr) <= PtrBits'(fetch_end - head.ptr) &&
      PtrBits'(head_end - head.ptr) <= PtrBits'(SegmentBeats));
  staged_in_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !empty && !head.gap && head.copy |-> 32'(buf_count) + 32'(pending_q) + 32'(granted_q ?
      LenBits'(pkt_len_q - pkt_left_q) : '0) == 32'(staged));
  granted_on_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) granted_q |-> head_data);
  reader_behind_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) PtrBits'(write_ptr_i - done_ptr_q) <= Full);
  grant_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pkt_grant_i |-> pkt_ready_o);
  buffer_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q |-> buf_ready || abandon);
  pop_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_pop_i |-> beat_valid_o);
  beat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_o && !beat_pop_i && !abandon |=> beat_valid_o && $stable(
      beat_data_o
  ));
  for (genvar q = 0; q < Cfg.pe_ports; q++) begin : gen_gap_sva
    gap_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        gap_valid_o[q] && !gap_ready_i[q] && !fence_i[q] |=> gap_valid_q[q] && $stable(
        gap_seq_o[q]
    ));
    gap_ready_when_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) gap_ready_i[q] |-> gap_valid_o[q]);
    no_packet_behind_gap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pkt_grant_i && (pkt_port_o == 1'(q)) |-> !gap_valid_q[q]);
  end
  stop_abandons :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stop_i && head_data && (to_send != '0) |-> abandon);
  read_is_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_o |-> free_i);
`endif

endmodule
