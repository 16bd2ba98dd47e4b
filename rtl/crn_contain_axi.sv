module crn_contain_axi #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    parameter type req_t = crn_pkg::crn_sub_req_t,
    parameter type rsp_t = crn_pkg::crn_sub_rsp_t,
    parameter int unsigned Port = 10,
    localparam int unsigned Channels = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input req_t req_i,
    input rsp_t rsp_i,

    output logic              [Channels-1:0] err_valid_o,
    output crn_pkg::crn_err_t [Channels-1:0] err_o,

    input logic clear_i
);

  import crn_pkg::*;

  localparam int unsigned ChanAw = 0;
  localparam int unsigned ChanW = 1;
  localparam int unsigned ChanAr = 2;
  localparam int unsigned RuleBits = 8;
  localparam int unsigned BeatBits = 9;
  localparam int unsigned SpanBits = 17;
  localparam int unsigned LenBits = 8;
  localparam logic [2:0] MaxSize = 3'($clog2(DataBits / 8));
  localparam logic [SpanBits-1:0] PageBytes = SpanBits'(4096);
  localparam logic [SpanBits-1:0] ExclusiveMax = SpanBits'(128);
  localparam logic [BeatBits-1:0] BurstMax = BeatBits'(256);

  // The checker follows this many write bursts whose address came before their data, and this
  // many whose data came before their address. An assertion checks that neither is exceeded.
  localparam int unsigned AddrAheadDepth = 8;
  localparam int unsigned DataAheadDepth = 4;

  typedef enum logic [RuleBits-1:0] {
    RuleNone         = 8'd0,
    RuleCross4k      = 8'd1,
    RuleWrapLen      = 8'd2,
    RuleWrapAlign    = 8'd3,
    RuleSize         = 8'd4,
    RuleBurstType    = 8'd5,
    RuleFixedLen     = 8'd6,
    RuleExclusive    = 8'd7,
    RuleCache        = 8'd8,
    RuleWlastEarly   = 8'd9,
    RuleWlastMissing = 8'd10,
    RuleValidDropped = 8'd11,
    RulePayload      = 8'd12
  } rule_e;

  typedef struct packed {
    logic no_last;
    logic [BeatBits-1:0] beats;
  } ahead_t;

  function automatic logic len_pow2(input logic [LenBits-1:0] len);
    len_pow2 = (len == 8'd0) || (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
  endfunction

  // address channel rules, lowest number first
  function automatic rule_e ax_rule(input logic [11:0] addr, input logic [LenBits-1:0] len,
                                    input logic [2:0] size, input logic [1:0] burst,
                                    input logic lock, input logic [3:1] cache);
    logic [11:0] size_mask;
    logic [11:0] aligned;
    logic [SpanBits-1:0] bytes;
    logic [SpanBits-1:0] span;
    logic exclusive_bad;
    size_mask = (12'd1 << size) - 12'd1;
    aligned = addr & ~size_mask;
    bytes = (SpanBits'(len) + SpanBits'(1)) << size;
    span = SpanBits'(aligned) + bytes;
    exclusive_bad = !len_pow2(len) || (bytes > ExclusiveMax);
    exclusive_bad |= (addr & (bytes[11:0] - 12'd1)) != '0;
    if ((burst == BurstIncr) && (span > PageBytes)) begin
      ax_rule = RuleCross4k;
    end else if ((burst == BurstWrap) && !(len_pow2(len) && (len != '0))) begin
      ax_rule = RuleWrapLen;
    end else if ((burst == BurstWrap) && ((addr & size_mask) != '0)) begin
      ax_rule = RuleWrapAlign;
    end else if (size > MaxSize) begin
      ax_rule = RuleSize;
    end else if (burst == 2'b11) begin
      ax_rule = RuleBurstType;
    end else if ((burst == BurstFixed) && (len > 8'd15)) begin
      ax_rule = RuleFixedLen;
    end else if (lock && exclusive_bad) begin
      ax_rule = RuleExclusive;
    end else if (!cache[1] && (cache[3:2] != '0)) begin
      ax_rule = RuleCache;
    end else begin
      ax_rule = RuleNone;
    end
  endfunction

  function automatic rule_e lowest(input rule_e first, input rule_e second);
    if (first == RuleNone) begin
      lowest = second;
    end else if ((second != RuleNone) && (second < first)) begin
      lowest = second;
    end else begin
      lowest = first;
    end
  endfunction

  // input register and the held payloads
  var type (req_i.aw) aw_q;
  var type (req_i.w) w_q;
  var type (req_i.ar) ar_q;
  logic aw_valid_q;
  logic aw_ready_q;
  logic w_valid_q;
  logic w_ready_q;
  logic ar_valid_q;
  logic ar_ready_q;

  always_ff @(posedge clk_i) begin
    if (req_i.aw_valid) begin
      aw_q <= req_i.aw;
    end
    if (req_i.w_valid) begin
      w_q <= req_i.w;
    end
    if (req_i.ar_valid) begin
      ar_q <= req_i.ar;
    end
  end

  // a manager that raised valid keeps it and its payload until ready
  logic aw_waiting;
  logic w_waiting;
  logic ar_waiting;
  logic aw_dropped_q;
  logic w_dropped_q;
  logic ar_dropped_q;
  logic aw_changed_q;
  logic w_changed_q;
  logic ar_changed_q;

  assign aw_waiting = aw_valid_q && !aw_ready_q;
  assign w_waiting  = w_valid_q && !w_ready_q;
  assign ar_waiting = ar_valid_q && !ar_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q   <= 1'b0;
      aw_ready_q   <= 1'b0;
      w_valid_q    <= 1'b0;
      w_ready_q    <= 1'b0;
      ar_valid_q   <= 1'b0;
      ar_ready_q   <= 1'b0;
      aw_dropped_q <= 1'b0;
      w_dropped_q  <= 1'b0;
      ar_dropped_q <= 1'b0;
      aw_changed_q <= 1'b0;
      w_changed_q  <= 1'b0;
      ar_changed_q <= 1'b0;
    end else if (clear_i) begin
      aw_valid_q   <= 1'b0;
      aw_ready_q   <= 1'b0;
      w_valid_q    <= 1'b0;
      w_ready_q    <= 1'b0;
      ar_valid_q   <= 1'b0;
      ar_ready_q   <= 1'b0;
      aw_dropped_q <= 1'b0;
      w_dropped_q  <= 1'b0;
      ar_dropped_q <= 1'b0;
      aw_changed_q <= 1'b0;
      w_changed_q  <= 1'b0;
      ar_changed_q <= 1'b0;
    end else begin
      aw_valid_q   <= req_i.aw_valid;
      aw_ready_q   <= rsp_i.aw_ready;
      w_valid_q    <= req_i.w_valid;
      w_ready_q    <= rsp_i.w_ready;
      ar_valid_q   <= req_i.ar_valid;
      ar_ready_q   <= rsp_i.ar_ready;
      aw_dropped_q <= aw_waiting && !req_i.aw_valid;
      w_dropped_q  <= w_waiting && !req_i.w_valid;
      ar_dropped_q <= ar_waiting && !req_i.ar_valid;
      aw_changed_q <= aw_waiting && req_i.aw_valid && (req_i.aw != aw_q);
      w_changed_q  <= w_waiting && req_i.w_valid && (req_i.w != w_q);
      ar_changed_q <= ar_waiting && req_i.ar_valid && (req_i.ar != ar_q);
    end
  end

  function automatic rule_e hold_rule(input logic dropped, input logic changed);
    if (dropped) begin
      hold_rule = RuleValidDropped;
    end else if (changed) begin
      hold_rule = RulePayload;
    end else begin
      hold_rule = RuleNone;
    end
  endfunction

  // address channels
  logic  aw_fire_q;
  logic  ar_fire_q;
  rule_e aw_content;
  rule_e ar_content;
  rule_e aw_rule;
  rule_e ar_rule;

  assign aw_fire_q = aw_valid_q && aw_ready_q;
  assign ar_fire_q = ar_valid_q && ar_ready_q;
  assign aw_content = ax_rule(
      aw_q.addr[11:0], aw_q.len, aw_q.size, aw_q.burst, aw_q.lock, aw_q.cache[3:1]
  );
  assign ar_content = ax_rule(
      ar_q.addr[11:0], ar_q.len, ar_q.size, ar_q.burst, ar_q.lock, ar_q.cache[3:1]
  );
  assign aw_rule = lowest(hold_rule(aw_dropped_q, aw_changed_q), aw_fire_q ? aw_content : RuleNone);
  assign ar_rule = lowest(hold_rule(ar_dropped_q, ar_changed_q), ar_fire_q ? ar_content : RuleNone);

  // write addresses waiting for their data, taken at the handshake itself
  logic addr_push;
  logic addr_push_ready;
  logic addr_valid;
  logic addr_pop;
  logic [LenBits-1:0] addr_len;
  logic [$clog2(AddrAheadDepth+1)-1:0] addr_count;

  assign addr_push = req_i.aw_valid && rsp_i.aw_ready;

  crn_fifo #(
      .Width(LenBits),
      .Depth(AddrAheadDepth),
      .Ram  (1'b0)
  ) u_addr_ahead (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(addr_push),
      .push_ready_o(addr_push_ready),
      .push_data_i (req_i.aw.len),
      .pop_valid_o (addr_valid),
      .pop_ready_i (addr_pop),
      .pop_data_o  (addr_len),
      .count_o     (addr_count)
  );

  // write data bursts that ended before their address came
  logic data_push;
  logic data_push_ready;
  logic data_valid;
  logic data_pop;
  ahead_t data_in;
  ahead_t data_head;
  logic [$clog2(DataAheadDepth+1)-1:0] data_count;

  crn_fifo #(
      .Width($bits(ahead_t)),
      .Depth(DataAheadDepth),
      .Ram  (1'b0)
  ) u_data_ahead (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(data_push),
      .push_ready_o(data_push_ready),
      .push_data_i (data_in),
      .pop_valid_o (data_valid),
      .pop_ready_i (data_pop),
      .pop_data_o  (data_head),
      .count_o     (data_count)
  );

  // WLAST against the burst length, in address order
  logic w_fire_q;
  logic [BeatBits-1:0] w_beats_q;
  logic [BeatBits-1:0] w_beats_next;
  logic [BeatBits-1:0] beats_now;
  logic [BeatBits-1:0] addr_beats;
  logic in_order;
  logic match;
  rule_e wlast_rule;
  rule_e w_rule;

  assign w_fire_q = w_valid_q && w_ready_q;
  assign beats_now = w_beats_q + 1'b1;
  assign addr_beats = BeatBits'(addr_len) + 1'b1;
  assign in_order = addr_valid && !data_valid;
  assign match = addr_valid && data_valid;
  assign data_pop = match;

  always_comb begin
    wlast_rule = RuleNone;
    addr_pop = 1'b0;
    data_push = 1'b0;
    data_in = '{no_last: !w_q.last, beats: beats_now};
    w_beats_next = w_beats_q;

    // a data burst that ran ahead meets its address
    if (match) begin
      addr_pop = 1'b1;
      if (data_head.no_last || (data_head.beats > addr_beats)) begin
        wlast_rule = RuleWlastMissing;
      end else if (data_head.beats < addr_beats) begin
        wlast_rule = RuleWlastEarly;
      end
    end

    if (w_fire_q) begin
      if (in_order) begin
        if (w_q.last && (beats_now < addr_beats)) begin
          wlast_rule = RuleWlastEarly;
        end else if (!w_q.last && (beats_now >= addr_beats)) begin
          wlast_rule = RuleWlastMissing;
        end
        if (w_q.last || (beats_now >= addr_beats)) begin
          addr_pop = 1'b1;
          w_beats_next = '0;
        end else begin
          w_beats_next = beats_now;
        end
      end else if (w_q.last || (beats_now == BurstMax)) begin
        data_push = 1'b1;
        w_beats_next = '0;
      end else begin
        w_beats_next = beats_now;
      end
    end

    w_rule = lowest(wlast_rule, hold_rule(w_dropped_q, w_changed_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beats_q <= '0;
    end else if (clear_i) begin
      w_beats_q <= '0;
    end else begin
      w_beats_q <= w_beats_next;
    end
  end

  // report, one per channel and cycle
  rule_e [Channels-1:0] rule;

  assign rule[ChanAw] = aw_rule;
  assign rule[ChanW]  = w_rule;
  assign rule[ChanAr] = ar_rule;

  always_comb begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      err_valid_o[channel] = (rule[channel] != RuleNone);
      err_o[channel] = '{
          cause: ErrAxiProtocol,
          port: PortIdBits'(Port),
          info: ErrInfoBits'({2'(channel), rule[channel]})
      };
    end
  end

  logic unused_taps;
  assign unused_taps = ^{
    addr_count,
    data_count,
    w_q.data,
    w_q.strb,
    aw_q.addr[AddrBits-1:12],
    aw_q.id,
    aw_q.prot,
    aw_q.qos,
    aw_q.cache[0],
    ar_q.addr[AddrBits-1:12],
    ar_q.id,
    ar_q.prot,
    ar_q.qos,
    ar_q.cache[0],
    req_i.b_ready,
    req_i.r_ready,
    rsp_i.b,
    rsp_i.b_valid,
    rsp_i.r,
    rsp_i.r_valid,
    Cfg.acq_ports
  };

`ifndef SYNTHESIS
  addr_ahead_followed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) addr_push && !clear_i |-> addr_push_ready);

  data_ahead_followed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_push && !clear_i |-> data_push_ready);

  // data is queued ahead only while no address waits for it
  data_ahead_without_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_push |-> !addr_valid || data_valid);

  no_beat_past_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_beats_q < BurstMax);
`endif

endmodule
