module crn_circuit_cal #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic [Cfg.port_max_circuits-1:0]      ctx_valid_i,
    input  logic [Cfg.port_max_circuits-1:0][4:0] ctx_slots_i,
    output logic                                  cal_valid_o,
    output logic                                  cal_ctx_o
);

  localparam int unsigned Slots = Cfg.cal_slots;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned AccBits = SlotBits + 1;
  localparam logic [SlotBits-1:0] LastSlot = SlotBits'(Slots - 1);
  localparam logic [AccBits-1:0] SlotCount = AccBits'(Slots);

  typedef struct packed {
    logic [AccBits-1:0] first;
    logic [AccBits-1:0] second;
  } build_key_t;

  logic [SlotBits-1:0] pointer_q;
  logic [Slots-1:0] active_own_q;
  logic [Slots-1:0] active_ctx_q;
  logic [Slots-2:0] shadow_own_q;
  logic [Slots-2:0] shadow_ctx_q;

  build_key_t want;
  build_key_t build_q;
  build_key_t built_q;
  logic building_q;
  logic [SlotBits-1:0] index_q;
  logic [AccBits-1:0] acc_first_q;
  logic [AccBits-1:0] acc_second_q;
  logic [AccBits-1:0] free_q;

  logic restart;
  logic last;
  logic [AccBits:0] sum_first;
  logic [AccBits:0] sum_second;
  logic own_first;
  logic own_second;
  logic [AccBits-1:0] acc_first_d;
  logic [AccBits-1:0] acc_second_d;

  // slot counts of the live contexts
  assign want.first = ctx_valid_i[0] ? AccBits'(ctx_slots_i[0]) : '0;
  assign want.second = ctx_valid_i[1] ? AccBits'(ctx_slots_i[1]) : '0;

  assign restart = building_q ? (want != build_q) : (want != built_q);
  assign last = building_q && (index_q == LastSlot);

  // accumulator walk: the first context over every slot, the second over the slots left free
  always_comb begin
    sum_first = {1'b0, acc_first_q} + {1'b0, build_q.first};
    own_first = (sum_first >= {1'b0, SlotCount});
    acc_first_d = own_first ? AccBits'(sum_first - {1'b0, SlotCount}) : AccBits'(sum_first);
    sum_second = {1'b0, acc_second_q} + {1'b0, build_q.second};
    own_second = !own_first && (sum_second >= {1'b0, free_q});
    acc_second_d = acc_second_q;
    if (!own_first) begin
      acc_second_d = own_second ? AccBits'(sum_second - {1'b0, free_q}) : AccBits'(sum_second);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      building_q <= 1'b0;
      build_q <= '0;
      built_q <= '0;
      index_q <= '0;
      acc_first_q <= '0;
      acc_second_q <= '0;
      free_q <= SlotCount;
      shadow_own_q <= '0;
      shadow_ctx_q <= '0;
      active_own_q <= '0;
      active_ctx_q <= '0;
    end else if (restart) begin
      building_q <= 1'b1;
      build_q <= want;
      index_q <= '0;
      acc_first_q <= '0;
      acc_second_q <= '0;
      free_q <= SlotCount - want.first;
    end else if (building_q) begin
      if (!last) begin
        shadow_own_q[index_q] <= own_first || own_second;
        shadow_ctx_q[index_q] <= own_second;
      end
      acc_first_q <= acc_first_d;
      acc_second_q <= acc_second_d;
      index_q <= index_q + 1'b1;
      if (last) begin
        building_q <= 1'b0;
        built_q <= build_q;
        active_own_q <= {own_first || own_second, shadow_own_q};
        active_ctx_q <= {own_second, shadow_ctx_q};
      end
    end
  end

  // slot pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else begin
      pointer_q <= pointer_q + 1'b1;
    end
  end

  // A build shows the slot it walks, so that new slot counts take effect in the cycle after a
  // change. A circuit started or moved then gains credit at once and builds no backlog that only
  // its small surplus would work off.
  logic slot_own;
  logic slot_ctx;

  always_comb begin
    if (building_q) begin
      slot_own = own_first || own_second;
      slot_ctx = own_second;
    end else begin
      slot_own = active_own_q[pointer_q];
      slot_ctx = active_ctx_q[pointer_q];
    end
  end

  assign cal_ctx_o   = slot_ctx;
  assign cal_valid_o = slot_own && ctx_valid_i[slot_ctx];

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.port_max_circuits == 2)
    else $fatal(1, "calendar built for two contexts per port");
    assert (Slots == (1 << SlotBits))
    else $fatal(1, "calendar slots must be a power of two");
  end

  // the walk places every slot only while the counts fit
  assert property (@(posedge clk_i) disable iff (!rst_ni) (want.first + want.second) <= SlotCount);
  assert property (@(posedge clk_i) disable iff (!rst_ni) building_q |-> (free_q >= build_q.second));
  assert property (@(posedge clk_i) disable iff (!rst_ni) last && !restart |->
                   (acc_first_d == '0) && (acc_second_d == '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !building_q |-> (index_q == '0));
`endif

endmodule
