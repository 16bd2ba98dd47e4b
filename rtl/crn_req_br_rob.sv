module crn_req_br_rob #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    parameter int unsigned IdBits = crn_pkg::SubIdBits,
    localparam int unsigned Ports = Cfg.mem_ports,
    localparam int unsigned SlotBits = crn_pkg::crn_slot_bits(Cfg),
    localparam int unsigned PortBits = crn_pkg::MemPortBits,
    localparam int unsigned LenBits = crn_pkg::BurstLenBits,
    localparam int unsigned DataBits = crn_pkg::DataBits,
    localparam int unsigned XferBits = 9,
    localparam int unsigned ShiftBits = 3
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic                               drop_i,
    output logic                               idle_o,
    output logic                               alloc_ready_o,
    output logic [ SlotBits-1:0]               alloc_slot_o,
    input  logic                               alloc_i,
    input  logic [   IdBits-1:0]               alloc_id_i,
    input  logic [ PortBits-1:0]               alloc_port_i,
    input  logic [  LenBits-1:0]               alloc_len_i,
    input  logic [ XferBits-1:0]               alloc_first_i,
    input  logic [ShiftBits-1:0]               alloc_shift_i,
    input  logic [ XferBits-1:0]               alloc_count_i,
    input  logic                               alloc_last_i,
    input  logic [          1:0]               alloc_err_i,
    input  logic [    Ports-1:0]               rob_valid_i,
    input  logic [    Ports-1:0][SlotBits-1:0] rob_slot_i,
    input  logic [    Ports-1:0][ LenBits-1:0] rob_beat_i,
    input  logic [    Ports-1:0][DataBits-1:0] rob_data_i,
    input  logic [    Ports-1:0][         1:0] rob_resp_i,
    output logic                               r_valid_o,
    input  logic                               r_ready_i,
    output logic [   IdBits-1:0]               r_id_o,
    output logic [ DataBits-1:0]               r_data_o,
    output logic [          1:0]               r_resp_o,
    output logic                               r_last_o
);

  import crn_pkg::*;

  localparam int unsigned Slots = Cfg.rob_slots;
  localparam int unsigned SlotAw = $clog2(Slots);
  localparam int unsigned Beats = MaxBurstBeats;
  localparam int unsigned RobDepth = Slots * Beats;
  localparam int unsigned RobAw = $clog2(RobDepth);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);

  typedef struct packed {
    logic [IdBits-1:0] id;
    logic [PortBits-1:0] port;
    logic [LenBits-1:0] len;
    logic [XferBits-1:0] first;
    logic [ShiftBits-1:0] shift;
    logic [XferBits-1:0] count;
    logic last;
    logic [1:0] err;
  } slot_t;

  typedef struct packed {
    logic [IdBits-1:0] id;
    logic [DataBits-1:0] data;
    logic [1:0] resp;
    logic last;
  } out_t;

  slot_t slot_q[Slots];
  logic [Slots-1:0] busy_q;
  logic [Slots-1:0] picked_q;
  logic [Slots-1:0][Slots-1:0] wait_q;
  logic [Slots-1:0][LenBits:0] arrived_q;
  logic [1:0] resp_q[Slots][Beats];

  // free slot search
  logic [SlotAw-1:0] alloc_slot;

  always_comb begin
    alloc_slot = '0;
    for (int s = int'(Slots) - 1; s >= 0; s--) begin
      if (!busy_q[s]) begin
        alloc_slot = SlotAw'(s);
      end
    end
  end

  assign alloc_ready_o = !(&busy_q);
  assign alloc_slot_o  = SlotBits'(alloc_slot);

  // beat arrival
  logic [Slots-1:0] arrive;
  logic [Slots-1:0] complete;

  always_comb begin
    arrive = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      for (int unsigned m = 0; m < Ports; m++) begin
        if (rob_valid_i[m] && rob_slot_i[m] == SlotBits'(s)) begin
          arrive[s] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      complete[s] = drop_i || (slot_q[s].err != RespOkay) ||
          (arrived_q[s] == {1'b0, slot_q[s].len} + 1'b1);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned m = 0; m < Ports; m++) begin
      if (rob_valid_i[m]) begin
        resp_q[rob_slot_i[m][SlotAw-1:0]][rob_beat_i[m]] <= rob_resp_i[m];
      end
    end
  end

  logic [Ports-1:0] bank_re;
  logic [RobAw-1:0] bank_raddr;
  logic [DataBits-1:0] bank_rdata[Ports];

  for (genvar m = 0; m < Ports; m++) begin : gen_bank
    crn_ram_1r1w #(
        .Depth(RobDepth),
        .Width(DataBits)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (rob_valid_i[m]),
        .waddr_i({rob_slot_i[m][SlotAw-1:0], rob_beat_i[m]}),
        .wdata_i(rob_data_i[m]),
        .re_i   (bank_re[m]),
        .raddr_i(bank_raddr),
        .rdata_o(bank_rdata[m])
    );
  end

  // head of each id chain, round robin among complete heads
  logic [Slots-1:0] candidate;
  logic [SlotAw-1:0] rr_q;
  logic [SlotAw-1:0] pick_slot;
  logic pick_found;
  logic pick;
  logic [Slots-1:0] pick_now;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      candidate[s] = busy_q[s] && !picked_q[s] && complete[s] && (wait_q[s] == '0);
    end
  end

  always_comb begin
    pick_found = 1'b0;
    pick_slot  = '0;
    for (int s = int'(Slots) - 1; s >= 0; s--) begin
      if (candidate[s]) begin
        pick_found = 1'b1;
        pick_slot  = SlotAw'(s);
      end
    end
    for (int s = int'(Slots) - 1; s >= 0; s--) begin
      if (candidate[s] && SlotAw'(s) >= rr_q) begin
        pick_slot = SlotAw'(s);
      end
    end
  end

  // next slot to emit, then the slot being emitted
  logic nxt_valid_q;
  logic [SlotAw-1:0] nxt_slot_q;
  logic take;

  logic cur_valid_q;
  logic [SlotAw-1:0] cur_slot_q;
  logic [LenBits-1:0] cur_beat_q;
  logic [XferBits-1:0] cur_beat_left_q;
  logic [XferBits-1:0] cur_left_q;
  logic [ShiftBits-1:0] cur_shift_q;
  logic [PortBits-1:0] cur_port_q;
  logic [IdBits-1:0] cur_id_q;
  logic cur_last_q;
  logic [1:0] cur_err_q;

  logic emit;
  logic emit_final;
  logic inflight_q;
  logic [OutCountBits-1:0] out_count;
  logic out_push_ready;
  slot_t nxt;
  logic unused_nxt_len;

  assign emit = cur_valid_q && (32'(out_count) + 32'(inflight_q) < OutDepth);
  assign emit_final = emit && (cur_left_q == XferBits'(1));
  assign take = nxt_valid_q && (!cur_valid_q || emit_final);
  assign pick = pick_found && (!nxt_valid_q || take);
  assign pick_now = pick ? (Slots'(1) << pick_slot) : '0;
  assign nxt = slot_q[nxt_slot_q];
  assign unused_nxt_len = ^nxt.len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nxt_valid_q <= 1'b0;
      nxt_slot_q  <= '0;
      rr_q        <= '0;
    end else if (clear_i) begin
      nxt_valid_q <= 1'b0;
      nxt_slot_q  <= '0;
      rr_q        <= '0;
    end else begin
      if (pick) begin
        nxt_valid_q <= 1'b1;
        nxt_slot_q  <= pick_slot;
        rr_q        <= pick_slot + 1'b1;
      end else if (take) begin
        nxt_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q     <= 1'b0;
      cur_slot_q      <= '0;
      cur_beat_q      <= '0;
      cur_beat_left_q <= '0;
      cur_left_q      <= '0;
      cur_shift_q     <= '0;
      cur_port_q      <= '0;
      cur_id_q        <= '0;
      cur_last_q      <= 1'b0;
      cur_err_q       <= RespOkay;
    end else if (clear_i) begin
      cur_valid_q     <= 1'b0;
      cur_slot_q      <= '0;
      cur_beat_q      <= '0;
      cur_beat_left_q <= '0;
      cur_left_q      <= '0;
      cur_shift_q     <= '0;
      cur_port_q      <= '0;
      cur_id_q        <= '0;
      cur_last_q      <= 1'b0;
      cur_err_q       <= RespOkay;
    end else if (take) begin
      cur_valid_q     <= 1'b1;
      cur_slot_q      <= nxt_slot_q;
      cur_beat_q      <= '0;
      cur_beat_left_q <= nxt.first;
      cur_left_q      <= nxt.count;
      cur_shift_q     <= nxt.shift;
      cur_port_q      <= nxt.port;
      cur_id_q        <= nxt.id;
      cur_last_q      <= nxt.last;
      cur_err_q       <= nxt.err;
    end else if (emit_final) begin
      cur_valid_q <= 1'b0;
    end else if (emit) begin
      cur_left_q <= cur_left_q - 1'b1;
      if (cur_beat_left_q == XferBits'(1)) begin
        cur_beat_q      <= cur_beat_q + 1'b1;
        cur_beat_left_q <= XferBits'(1) << cur_shift_q;
      end else begin
        cur_beat_left_q <= cur_beat_left_q - 1'b1;
      end
    end
  end

  // slot table
  logic [Slots-1:0] wait_row;

  always_comb begin
    for (int unsigned t = 0; t < Slots; t++) begin
      wait_row[t] = busy_q[t] && !picked_q[t] && !pick_now[t] && (slot_q[t].id == alloc_id_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      picked_q  <= '0;
      wait_q    <= '0;
      arrived_q <= '0;
      for (int unsigned s = 0; s < Slots; s++) begin
        slot_q[s] <= '0;
      end
    end else if (clear_i) begin
      busy_q    <= '0;
      picked_q  <= '0;
      wait_q    <= '0;
      arrived_q <= '0;
      for (int unsigned s = 0; s < Slots; s++) begin
        slot_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        wait_q[s] <= wait_q[s] & ~pick_now;
        if (arrive[s]) begin
          arrived_q[s] <= arrived_q[s] + 1'b1;
        end
      end
      picked_q <= picked_q | pick_now;
      if (emit_final) begin
        busy_q[cur_slot_q] <= 1'b0;
      end
      if (alloc_i) begin
        busy_q[alloc_slot] <= 1'b1;
        picked_q[alloc_slot] <= 1'b0;
        wait_q[alloc_slot] <= wait_row;
        arrived_q[alloc_slot] <= '0;
        slot_q[alloc_slot] <= '{
            id: alloc_id_i,
            port: alloc_port_i,
            len: alloc_len_i,
            first: alloc_first_i,
            shift: alloc_shift_i,
            count: alloc_count_i,
            last: alloc_last_i,
            err: alloc_err_i
        };
      end
    end
  end

  // bank read, then output queue
  logic [IdBits-1:0] meta_id_q;
  logic meta_last_q;
  logic [1:0] meta_err_q;
  logic [PortBits-1:0] meta_port_q;
  logic [1:0] meta_resp_q;
  logic [DataBits-1:0] read_data;
  out_t out_in;
  out_t out_head;

  always_comb begin
    for (int unsigned m = 0; m < Ports; m++) begin
      bank_re[m] = emit && !drop_i && (cur_err_q == RespOkay) && (cur_port_q == PortBits'(m));
    end
  end

  assign bank_raddr = {cur_slot_q, cur_beat_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q  <= 1'b0;
      meta_id_q   <= '0;
      meta_last_q <= 1'b0;
      meta_err_q  <= RespOkay;
      meta_port_q <= '0;
      meta_resp_q <= RespOkay;
    end else if (clear_i) begin
      inflight_q  <= 1'b0;
      meta_id_q   <= '0;
      meta_last_q <= 1'b0;
      meta_err_q  <= RespOkay;
      meta_port_q <= '0;
      meta_resp_q <= RespOkay;
    end else begin
      inflight_q <= emit;
      if (emit) begin
        meta_id_q   <= cur_id_q;
        meta_last_q <= cur_last_q && (cur_left_q == XferBits'(1));
        meta_err_q  <= drop_i ? RespSlverr : cur_err_q;
        meta_port_q <= cur_port_q;
        meta_resp_q <= resp_q[cur_slot_q][cur_beat_q];
      end
    end
  end

  always_comb begin
    read_data = bank_rdata[0];
    for (int unsigned m = 1; m < Ports; m++) begin
      if (meta_port_q == PortBits'(m)) begin
        read_data = bank_rdata[m];
      end
    end
  end

  assign out_in = '{
          id: meta_id_q,
          data: (meta_err_q != RespOkay) ? '0 : read_data,
          resp: (meta_err_q != RespOkay) ? meta_err_q : meta_resp_q,
          last: meta_last_q
      };

  crn_fifo #(
      .Width($bits(out_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(inflight_q),
      .push_ready_o(out_push_ready),
      .push_data_i (out_in),
      .pop_valid_o (r_valid_o),
      .pop_ready_i (r_ready_i),
      .pop_data_o  (out_head),
      .count_o     (out_count)
  );

  assign idle_o   = (busy_q == '0) && !inflight_q && (out_count == '0);

  assign r_id_o   = out_head.id;
  assign r_data_o = out_head.data;
  assign r_resp_o = out_head.resp;
  assign r_last_o = out_head.last;

`ifndef SYNTHESIS
  logic [Slots-1:0] slot_ports_hit;
  logic [Slots-1:0] self_wait;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      int unsigned hits;
      hits = 0;
      for (int unsigned m = 0; m < Ports; m++) begin
        hits += 32'(rob_valid_i[m] && rob_slot_i[m] == SlotBits'(s));
      end
      slot_ports_hit[s] = hits > 1;
      self_wait[s] = wait_q[s][s];
    end
  end

  alloc_has_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) alloc_i |-> alloc_ready_o);
  one_port_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) slot_ports_hit == '0);
  beats_only_for_waiting_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      (arrive & ~(busy_q & ~picked_q & ~complete)) == '0);
  out_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) inflight_q |-> out_push_ready);
  no_self_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) self_wait == '0);
  emitted_slot_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      cur_valid_q |-> busy_q[cur_slot_q] && picked_q[cur_slot_q]);
  next_slot_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      nxt_valid_q |-> busy_q[nxt_slot_q] && picked_q[nxt_slot_q]);
  beat_in_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      emit && cur_err_q == RespOkay |->
      cur_beat_q <= slot_q[cur_slot_q].len);
  r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      r_valid_o && !r_ready_i |=> r_valid_o && $stable(
      {r_id_o, r_data_o, r_resp_o, r_last_o}
  ));
`endif

endmodule
