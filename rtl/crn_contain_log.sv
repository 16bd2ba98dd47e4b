module crn_contain_log #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    parameter int unsigned Sources = 4,
    localparam int unsigned EntryBits = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              [Sources-1:0] event_valid_i,
    input crn_pkg::crn_err_t [Sources-1:0] event_i,

    output logic                 errlog_valid_o,
    output logic [EntryBits-1:0] errlog_o,
    input  logic                 errlog_pop_i,
    output logic                 err_irq_o
);

  import crn_pkg::*;

  localparam int unsigned StampBits = 32;
  localparam int unsigned DropBits = 8;
  localparam int unsigned DetailBits = ErrInfoBits - DropBits;
  localparam int unsigned DropSumBits = DropBits + 1;
  localparam int unsigned CountBits = $clog2(Cfg.errlog_depth + 1);
  localparam logic [DropSumBits-1:0] DropMax = DropSumBits'({DropBits{1'b1}});

  typedef struct packed {
    logic [StampBits-1:0] stamp;
    crn_err_cause_e cause;
    logic [PortIdBits-1:0] port;
    logic [DropBits-1:0] dropped;
    logic [DetailBits-1:0] detail;
  } entry_t;

  typedef struct packed {
    logic [StampBits-1:0] stamp;
    crn_err_cause_e cause;
    logic [PortIdBits-1:0] port;
    logic [DetailBits-1:0] detail;
  } slot_t;

  // event time
  // Every source reports one cycle after its input register took the event, so the stamp starts
  // at all ones and reads the cycle of the event itself, counted from the end of reset.
  logic [StampBits-1:0] stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q <= '1;
    end else begin
      stamp_q <= stamp_q + 1'b1;
    end
  end

  // one waiting error per source
  logic  [Sources-1:0] slot_valid_q;
  slot_t [Sources-1:0] slot_q;
  logic  [Sources-1:0] grant;
  logic  [Sources-1:0] slot_free;
  logic  [Sources-1:0] slot_take;
  logic  [Sources-1:0] drop;

  assign slot_free = ~slot_valid_q | grant;
  assign slot_take = event_valid_i & slot_free;
  assign drop = event_valid_i & ~slot_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= (slot_valid_q & ~grant) | slot_take;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned source = 0; source < Sources; source++) begin
      if (slot_take[source]) begin
        slot_q[source] <= '{
            stamp: stamp_q,
            cause: event_i[source].cause,
            port: event_i[source].port,
            detail: event_i[source].info[DetailBits-1:0]
        };
      end
    end
  end

  // Round robin over the waiting slots. The sources above the last winner are kept as a mask,
  // so the pick is one-hot from registers with no index compare or decode.
  logic [Sources-1:0] above_q;
  logic [Sources-1:0] above_waiting;
  logic [Sources-1:0] candidates;
  logic [Sources-1:0] above_pick;
  logic [Sources-1:0] pick;
  logic push_valid;
  logic push_ready;
  logic push;

  assign above_waiting = slot_valid_q & above_q;
  assign candidates = (above_waiting != '0) ? above_waiting : slot_valid_q;

  // lowest candidate wins
  logic earlier;

  always_comb begin
    earlier = 1'b0;
    for (int unsigned source = 0; source < Sources; source++) begin
      above_pick[source] = earlier;
      earlier = earlier || candidates[source];
    end
    pick = candidates & ~above_pick;
  end

  assign push_valid = |slot_valid_q;
  assign push = push_valid && push_ready;
  assign grant = push ? pick : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= ~Sources'(1);
    end else if (push) begin
      above_q <= above_pick;
    end
  end

  slot_t chosen;

  always_comb begin
    chosen = '0;
    for (int unsigned source = 0; source < Sources; source++) begin
      chosen |= slot_q[source] & {$bits(slot_t) {pick[source]}};
    end
  end

  // dropped errors, counted into the next entry written
  logic [Sources-1:0] drop_q;
  logic [DropBits-1:0] dropped_q;
  logic [DropSumBits-1:0] drop_sum;
  logic [DropBits-1:0] drop_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
    end else begin
      drop_q <= drop;
    end
  end

  always_comb begin
    drop_sum = DropSumBits'(dropped_q);
    for (int unsigned source = 0; source < Sources; source++) begin
      drop_sum = drop_sum + DropSumBits'(drop_q[source]);
    end
  end

  assign drop_total = (drop_sum > DropMax) ? DropMax[DropBits-1:0] : drop_sum[DropBits-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= '0;
    end else begin
      dropped_q <= push ? '0 : drop_total;
    end
  end

  // log fifo
  entry_t push_entry;
  entry_t head;
  logic [CountBits-1:0] count;

  assign push_entry = '{
          stamp: chosen.stamp,
          cause: chosen.cause,
          port: chosen.port,
          dropped: drop_total,
          detail: chosen.detail
      };

  crn_fifo #(
      .Width(EntryBits),
      .Depth(Cfg.errlog_depth),
      .Ram  (1'b0)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_entry),
      .pop_valid_o (errlog_valid_o),
      .pop_ready_i (errlog_pop_i),
      .pop_data_o  (head),
      .count_o     (count)
  );

  assign errlog_o  = head;
  assign err_irq_o = push;

  logic unused_info;
  always_comb begin
    unused_info = ^count;
    for (int unsigned source = 0; source < Sources; source++) begin
      unused_info ^= ^event_i[source].info[ErrInfoBits-1:DetailBits];
    end
  end

`ifndef SYNTHESIS
  logic [Sources-1:0] info_high;

  always_comb begin
    for (int unsigned source = 0; source < Sources; source++) begin
      info_high[source] = event_valid_i[source] &&
          (event_i[source].info[ErrInfoBits-1:DetailBits] != '0);
    end
  end

  detail_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) info_high == '0);

  pop_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) errlog_pop_i |-> errlog_valid_o);

  one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));

  grant_is_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant & ~slot_valid_q) == '0);

  irq_with_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_irq_o |=> errlog_valid_o);

  never_pushed_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> count < CountBits'(Cfg.errlog_depth));

  waiting_slot_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid && push_ready |-> grant != '0);
`endif

endmodule
