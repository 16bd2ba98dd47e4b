module crn_req_br_rob_prop #(
    parameter int unsigned Slots = 4,
    parameter int unsigned Ports = 2,
    parameter int unsigned IdBits = 2,
    localparam int unsigned SlotBits = $clog2(Slots),
    localparam int unsigned PortBits = crn_pkg::MemPortBits,
    localparam int unsigned LenBits = crn_pkg::BurstLenBits,
    localparam int unsigned XferBits = 9,
    localparam int unsigned ShiftBits = 3
) (
    input logic clk_i,

    input logic                              alloc_i,
    input logic [  IdBits-1:0]               alloc_id_i,
    input logic [PortBits-1:0]               alloc_port_i,
    input logic                              alloc_long_i,
    input logic                              alloc_last_i,
    input logic [         1:0]               alloc_err_i,
    input logic                              mark_i,
    input logic                              mark_later_i,
    input logic [   Ports-1:0]               beat_i,
    input logic [   Ports-1:0][SlotBits-1:0] beat_slot_i,
    input logic                              r_ready_i
);

  import crn_pkg::*;

  function automatic crn_cfg_t harness_cfg();
    crn_cfg_t cfg;
    cfg = CrnCfgReduced;
    cfg.mem_ports = Ports;
    cfg.rob_slots = Slots;
    return cfg;
  endfunction

  localparam crn_cfg_t Cfg = harness_cfg();
  localparam int unsigned SlotAw = $clog2(Slots);

  // reset in the first cycle only
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // The watched id is the free initial value of a register that never changes. A testbench
  // sets it at the start.
  logic [IdBits-1:0] watched;

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    watched <= watched;
  end
`endif

  // Bursts of one or two full-width beats. Two bursts of the watched id are tracked: a first one,
  // allocated with mark_i, whose beats come back with EXOKAY, and a later one, allocated with
  // mark_later_i while beats of the first are still due, whose beats come back with DECERR. Every
  // other memory beat is OKAY and an allocation error is SLVERR, so the two codes name the two
  // bursts at the output. A new pair is tracked once both have left.
  logic alloc_ready;
  logic [SlotBits-1:0] alloc_slot;
  logic alloc;
  logic [1:0] alloc_err;
  logic track_first;
  logic track_later;
  logic [LenBits-1:0] alloc_len;
  logic [PortBits-1:0] alloc_port;

  logic [Slots-1:0] busy_q;
  logic [Slots-1:0][PortBits-1:0] slot_port_q;
  logic [Slots-1:0] slot_long_q;
  logic [Slots-1:0] slot_ok_q;
  logic [Slots-1:0][1:0] slot_mark_q;
  logic [Slots-1:0][1:0] slot_beats_q;
  logic [1:0] first_left_q;
  logic first_last_q;
  logic [1:0] later_left_q;
  logic later_q;
  logic [SlotAw-1:0] first_slot_q;
  logic [SlotAw-1:0] later_slot_q;

  assign alloc = alloc_i && alloc_ready;
  assign track_first = mark_i && (alloc_id_i == watched) && (first_left_q == '0) && !later_q;
  assign track_later = mark_later_i && (alloc_id_i == watched) && (first_left_q != '0) && !later_q;
  assign alloc_err = (track_first || track_later) ? RespOkay :
      (alloc_err_i != RespOkay) ? RespSlverr : RespOkay;
  assign alloc_len = LenBits'(alloc_long_i);
  assign alloc_port = (32'(alloc_port_i) < Ports) ? alloc_port_i : '0;

  // memory beats for slots that still wait, from their own port, in burst order
  logic [Ports-1:0] beat;
  logic [Ports-1:0][LenBits-1:0] beat_index;
  logic [Ports-1:0][1:0] beat_resp;

  always_comb begin
    for (int unsigned m = 0; m < Ports; m++) begin
      beat[m] = beat_i[m] && (32'(beat_slot_i[m]) < Slots) && busy_q[beat_slot_i[m][SlotAw-1:0]] &&
          slot_ok_q[beat_slot_i[m][SlotAw-1:0]] &&
          (slot_port_q[beat_slot_i[m][SlotAw-1:0]] == PortBits'(m)) &&
          (slot_beats_q[beat_slot_i[m][SlotAw-1:0]] !=
           2'(slot_long_q[beat_slot_i[m][SlotAw-1:0]]) + 2'd1);
      beat_index[m] = LenBits'(slot_beats_q[beat_slot_i[m][SlotAw-1:0]]);
      beat_resp[m] = slot_mark_q[beat_slot_i[m][SlotAw-1:0]];
    end
  end

  logic r_valid;
  logic [IdBits-1:0] r_id;
  logic [1:0] r_resp;
  logic r_last;
  logic idle;

  crn_req_br_rob #(
      .Cfg   (Cfg),
      .IdBits(IdBits)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (1'b0),
      .drop_i       (1'b0),
      .idle_o       (idle),
      .alloc_ready_o(alloc_ready),
      .alloc_slot_o (alloc_slot),
      .alloc_i      (alloc),
      .alloc_id_i   (alloc_id_i),
      .alloc_port_i (alloc_port),
      .alloc_len_i  (alloc_len),
      .alloc_first_i(XferBits'(1)),
      .alloc_shift_i('0),
      .alloc_count_i(XferBits'(alloc_len) + XferBits'(1)),
      .alloc_last_i (alloc_last_i),
      .alloc_err_i  (alloc_err),
      .rob_valid_i  (beat),
      .rob_slot_i   (beat_slot_i),
      .rob_beat_i   (beat_index),
      .rob_data_i   ('0),
      .rob_resp_i   (beat_resp),
      .r_valid_o    (r_valid),
      .r_ready_i    (r_ready_i),
      .r_id_o       (r_id),
      .r_data_o     (),
      .r_resp_o     (r_resp),
      .r_last_o     (r_last)
  );

  // A slot's record is replaced when the unit hands the slot out again. Until then its beat count
  // stays full, so no further beat is sent for it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      slot_port_q <= '0;
      slot_long_q <= '0;
      slot_ok_q <= '0;
      slot_mark_q <= '0;
      slot_beats_q <= '0;
    end else begin
      for (int unsigned m = 0; m < Ports; m++) begin
        if (beat[m]) begin
          slot_beats_q[beat_slot_i[m][SlotAw-1:0]] <=
              slot_beats_q[beat_slot_i[m][SlotAw-1:0]] + 1'b1;
        end
      end
      if (alloc) begin
        busy_q[alloc_slot[SlotAw-1:0]] <= 1'b1;
        slot_port_q[alloc_slot[SlotAw-1:0]] <= alloc_port;
        slot_long_q[alloc_slot[SlotAw-1:0]] <= alloc_long_i;
        slot_ok_q[alloc_slot[SlotAw-1:0]] <= alloc_err == RespOkay;
        slot_mark_q[alloc_slot[SlotAw-1:0]] <= track_first ? RespExokay :
            track_later ? RespDecerr : RespOkay;
        slot_beats_q[alloc_slot[SlotAw-1:0]] <= '0;
      end
    end
  end

  // Order check. A beat of the first tracked burst leaves only while it has beats due, and a beat
  // of the later one only once every beat of the first has left.
  logic out;
  logic out_first;
  logic out_later;
  logic order_kept;

  assign out = r_valid && r_ready_i;
  assign out_first = out && (r_resp == RespExokay);
  assign out_later = out && (r_resp == RespDecerr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_left_q <= '0;
      first_last_q <= 1'b0;
      later_left_q <= '0;
      later_q <= 1'b0;
      first_slot_q <= '0;
      later_slot_q <= '0;
    end else begin
      if (out_first && (first_left_q != '0)) begin
        first_left_q <= first_left_q - 1'b1;
      end
      if (out_later && (later_left_q != '0)) begin
        later_left_q <= later_left_q - 1'b1;
        if (later_left_q == 2'd1) begin
          later_q <= 1'b0;
        end
      end
      if (alloc && track_first) begin
        first_left_q <= 2'(alloc_len) + 2'd1;
        first_last_q <= alloc_last_i;
        first_slot_q <= alloc_slot[SlotAw-1:0];
      end
      if (alloc && track_later) begin
        later_left_q <= 2'(alloc_len) + 2'd1;
        later_q <= 1'b1;
        later_slot_q <= alloc_slot[SlotAw-1:0];
      end
    end
  end

  assign order_kept = !out || (!out_first && !out_later) ||
      (out_first && (r_id == watched) && (first_left_q != '0) &&
       (r_last == (first_last_q && (first_left_q == 2'd1)))) ||
      (out_later && (r_id == watched) && (first_left_q == '0) && (later_left_q != '0));

  // Invariants that make the check inductive. They relate the unit's slots, its emit stages and
  // its output queue to the harness's records, and hold in every reachable state.
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutPtrBits = 2;
  localparam int unsigned OutBits = IdBits + crn_pkg::DataBits + 3;

  logic [Slots-1:0] in_next;
  logic [Slots-1:0] in_cur;
  logic [Slots-1:0][2:0] due;
  logic [1:0] meta_resp;
  logic [2:0] queued;
  logic [2:0] queue_first;
  logic [2:0] queue_later;
  logic queue_later_seen;
  logic [2:0] first_count;
  logic [2:0] later_count;
  logic slots_ok;
  logic stages_ok;
  logic queue_ok;
  logic counts_ok;

  always_comb begin
    slots_ok = 1'b1;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      in_next[slot] = dut.nxt_valid_q && (dut.nxt_slot_q == SlotAw'(slot));
      in_cur[slot] = dut.cur_valid_q && (dut.cur_slot_q == SlotAw'(slot));
      due[slot] = !dut.busy_q[slot] ? 3'd0 :
          (!dut.picked_q[slot] || in_next[slot]) ? 3'(slot_long_q[slot]) + 3'd1 :
          in_cur[slot] ? 3'(dut.cur_left_q) : 3'd0;
      slots_ok = slots_ok && (slot_mark_q[slot] != RespSlverr) && !dut.wait_q[slot][slot];
      if (dut.busy_q[slot]) begin
        slots_ok = slots_ok && busy_q[slot] && (dut.slot_q[slot].len == LenBits'(slot_long_q[slot])) &&
            (dut.slot_q[slot].port == slot_port_q[slot]) && (32'(slot_port_q[slot]) < Ports) &&
            (dut.slot_q[slot].first == XferBits'(1)) && (dut.slot_q[slot].shift == '0) &&
            (dut.slot_q[slot].count == XferBits'(slot_long_q[slot]) + XferBits'(1)) &&
            ((dut.slot_q[slot].err == RespOkay) == slot_ok_q[slot]) &&
            ((dut.slot_q[slot].err == RespOkay) || (dut.slot_q[slot].err == RespSlverr));
        if (slot_ok_q[slot]) begin
          slots_ok = slots_ok && (dut.arrived_q[slot] == (LenBits + 1)'(slot_beats_q[slot])) &&
              (slot_beats_q[slot] <= 2'(slot_long_q[slot]) + 2'd1);
          for (int unsigned b = 0; b < 2; b++) begin
            if (b < 32'(slot_beats_q[slot])) begin
              slots_ok = slots_ok && (dut.resp_q[slot][b] == slot_mark_q[slot]);
            end
          end
        end else begin
          slots_ok = slots_ok && (slot_beats_q[slot] == '0) && (slot_mark_q[slot] == RespOkay);
        end
        if (slot_mark_q[slot] == RespExokay) begin
          slots_ok = slots_ok && (first_slot_q == SlotAw'(slot)) &&
              (dut.slot_q[slot].id == watched) && (dut.slot_q[slot].last == first_last_q);
        end
        if (slot_mark_q[slot] == RespDecerr) begin
          slots_ok = slots_ok && (later_slot_q == SlotAw'(slot)) && (dut.slot_q[slot].id == watched);
        end
        for (int unsigned other = 0; other < Slots; other++) begin
          if (dut.wait_q[slot][other]) begin
            slots_ok = slots_ok && dut.busy_q[other] && !dut.picked_q[other] && !dut.picked_q[slot];
          end
        end
        if (dut.picked_q[slot]) begin
          slots_ok = slots_ok && (in_next[slot] || in_cur[slot]) &&
              (!slot_ok_q[slot] || (slot_beats_q[slot] == 2'(slot_long_q[slot]) + 2'd1));
        end
      end else begin
        slots_ok = slots_ok && (!busy_q[slot] || !slot_ok_q[slot] ||
                                (slot_beats_q[slot] == 2'(slot_long_q[slot]) + 2'd1));
      end
    end

    stages_ok = 1'b1;
    if (dut.nxt_valid_q) begin
      stages_ok = stages_ok && dut.busy_q[dut.nxt_slot_q] && dut.picked_q[dut.nxt_slot_q] &&
          !(dut.cur_valid_q && (dut.cur_slot_q == dut.nxt_slot_q));
    end
    if (dut.cur_valid_q) begin
      stages_ok = stages_ok && dut.busy_q[dut.cur_slot_q] && dut.picked_q[dut.cur_slot_q] &&
          (dut.cur_left_q != '0) && (dut.cur_beat_left_q == XferBits'(1)) &&
          (dut.cur_left_q <= XferBits'(slot_long_q[dut.cur_slot_q]) + XferBits'(1)) &&
          (dut.cur_shift_q == '0) &&
          (XferBits'(dut.cur_beat_q) + dut.cur_left_q ==
           XferBits'(slot_long_q[dut.cur_slot_q]) + XferBits'(1)) &&
          (dut.cur_err_q == dut.slot_q[dut.cur_slot_q].err) &&
          (dut.cur_id_q == dut.slot_q[dut.cur_slot_q].id) &&
          (dut.cur_port_q == dut.slot_q[dut.cur_slot_q].port) &&
          (dut.cur_last_q == dut.slot_q[dut.cur_slot_q].last);
    end

    // the output queue, oldest first, and the beat read in the cycle before
    meta_resp = (dut.meta_err_q != RespOkay) ? dut.meta_err_q : dut.meta_resp_q;
    queued = 3'(dut.u_out_fifo.count_q);
    queue_ok = (32'(dut.u_out_fifo.count_q) + 32'(dut.inflight_q) <= OutDepth) &&
        (dut.u_out_fifo.gen_flops.write_ptr_q ==
         OutPtrBits'(dut.u_out_fifo.gen_flops.read_ptr_q + OutPtrBits'(dut.u_out_fifo.count_q))) &&
        (!dut.inflight_q || ((dut.meta_err_q == RespOkay) || (dut.meta_err_q == RespSlverr)));
    queue_first = '0;
    queue_later = '0;
    queue_later_seen = 1'b0;
    for (int unsigned i = 0; i < OutDepth; i++) begin
      logic [OutBits-1:0] entry;
      logic [1:0] resp;
      logic last;
      entry = dut.u_out_fifo.gen_flops.data_q[OutPtrBits'(
          dut.u_out_fifo.gen_flops.read_ptr_q + OutPtrBits'(i))];
      resp = entry[2:1];
      last = entry[0];
      if ((i < 32'(queued)) && ((resp == RespExokay) || (resp == RespDecerr))) begin
        queue_ok = queue_ok && (entry[OutBits-1-:IdBits] == watched);
      end
      if (i < 32'(queued)) begin
        if (resp == RespExokay) begin
          queue_ok = queue_ok && !queue_later_seen &&
              (last == (first_last_q && (3'(first_left_q) == queue_first + 3'd1)));
          queue_first = queue_first + 3'd1;
        end
        if (resp == RespDecerr) begin
          queue_later_seen = 1'b1;
          queue_later = queue_later + 3'd1;
        end
      end
    end
    if (dut.inflight_q && ((meta_resp == RespExokay) || (meta_resp == RespDecerr))) begin
      queue_ok = queue_ok && (dut.meta_id_q == watched);
    end
    if (dut.inflight_q && (meta_resp == RespExokay)) begin
      queue_ok = queue_ok && !queue_later_seen &&
          (dut.meta_last_q == (first_last_q && (3'(first_left_q) == queue_first + 3'd1)));
    end

    // every beat of a tracked burst still due is in its slot, read or queued, and the later
    // burst stays behind the first
    first_count = queue_first + 3'(dut.inflight_q && (meta_resp == RespExokay)) +
        ((dut.busy_q[first_slot_q] && (slot_mark_q[first_slot_q] == RespExokay)) ?
         due[first_slot_q] : 3'd0);
    later_count = queue_later + 3'(dut.inflight_q && (meta_resp == RespDecerr)) +
        ((dut.busy_q[later_slot_q] && (slot_mark_q[later_slot_q] == RespDecerr)) ?
         due[later_slot_q] : 3'd0);
    counts_ok = (first_count == 3'(first_left_q)) && (later_count == 3'(later_left_q)) &&
        (later_q == (later_left_q != '0));
    if (later_q && dut.busy_q[first_slot_q] && (slot_mark_q[first_slot_q] == RespExokay)) begin
      counts_ok = counts_ok && (queue_later == '0) &&
          !(dut.inflight_q && (meta_resp == RespDecerr)) && !in_cur[later_slot_q] &&
          dut.busy_q[later_slot_q] && (slot_mark_q[later_slot_q] == RespDecerr);
      if (!dut.picked_q[first_slot_q]) begin
        counts_ok = counts_ok && !dut.picked_q[later_slot_q] &&
            dut.wait_q[later_slot_q][first_slot_q];
      end
      if (in_next[first_slot_q]) begin
        counts_ok = counts_ok && !dut.picked_q[later_slot_q];
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (order_kept);
      assert (slots_ok);
      assert (stages_ok);
      assert (queue_ok);
      assert (counts_ok);
    end
  end
`else
  slots_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_ok);
  stages_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stages_ok);
  queue_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_ok);
  counts_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counts_ok);
  same_id_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_kept);
`endif

endmodule
