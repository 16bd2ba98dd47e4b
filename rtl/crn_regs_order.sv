module crn_regs_order #(
    parameter int unsigned Depth = 8,
    parameter int unsigned DataBits = 32,
    parameter int unsigned Tags = 4,
    localparam int unsigned SlotBits = $clog2(Depth),
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                push_i,
    input  logic                push_done_i,
    input  logic [         1:0] push_resp_i,
    input  logic [DataBits-1:0] push_data_i,
    output logic [SlotBits-1:0] push_slot_o,
    output logic                room_o,

    input logic [Tags-1:0]               end_i,
    input logic [Tags-1:0][SlotBits-1:0] end_slot_i,
    input logic [Tags-1:0][         1:0] end_resp_i,
    input logic [Tags-1:0][DataBits-1:0] end_data_i,

    output logic                valid_o,
    output logic [         1:0] resp_o,
    output logic [DataBits-1:0] data_o,
    input  logic                ready_i
);

  logic [Depth-1:0] done_q;
  logic [Depth-1:0][1:0] resp_q;
  logic [Depth-1:0][DataBits-1:0] data_q;
  logic [SlotBits-1:0] head_q;
  logic [SlotBits-1:0] tail_q;
  logic [CountBits-1:0] count_q;
  logic pop;

  logic [Depth-1:0] slot_end;
  logic [Depth-1:0][1:0] slot_resp;
  logic [Depth-1:0][DataBits-1:0] slot_data;

  assign room_o = 32'(count_q) < Depth;
  assign push_slot_o = tail_q;
  assign valid_o = (count_q != '0) && done_q[head_q];
  assign resp_o = resp_q[head_q];
  assign data_o = data_q[head_q];
  assign pop = valid_o && ready_i;

  // each slot is named by at most one ending access
  always_comb begin
    slot_end  = '0;
    slot_resp = '0;
    slot_data = '0;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        if (end_i[tag] && end_slot_i[tag] == SlotBits'(slot)) begin
          slot_end[slot]  = 1'b1;
          slot_resp[slot] = slot_resp[slot] | end_resp_i[tag];
          slot_data[slot] = slot_data[slot] | end_data_i[tag];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q  <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        if (slot_end[slot]) begin
          done_q[slot] <= 1'b1;
        end
      end
      if (pop) begin
        done_q[head_q] <= 1'b0;
        head_q <= (32'(head_q) == Depth - 1) ? '0 : head_q + 1'b1;
      end
      if (push_i) begin
        done_q[tail_q] <= push_done_i;
        tail_q <= (32'(tail_q) == Depth - 1) ? '0 : tail_q + 1'b1;
      end
      count_q <= count_q + CountBits'(push_i) - CountBits'(pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_q <= '0;
      data_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        if (slot_end[slot]) begin
          resp_q[slot] <= slot_resp[slot];
          data_q[slot] <= slot_data[slot];
        end
      end
      if (push_i) begin
        resp_q[tail_q] <= push_resp_i;
        data_q[tail_q] <= push_data_i;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2 && Depth == 2 ** SlotBits)
    else $fatal(1, "response order depth must be a power of two");
  end

  push_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> room_o);
  end_of_pending_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_end & done_q) == '0);
  end_not_on_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !slot_end[tail_q]);
  response_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !ready_i |=> valid_o && $stable(
      resp_o
  ) && $stable(
      data_o
  ));
  count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Depth);

  for (genvar tag = 0; tag < Tags; tag++) begin : gen_end_checks
    end_in_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        end_i[tag] |-> CountBits'(SlotBits'(end_slot_i[tag] - head_q)) < count_q);
    for (genvar other = tag + 1; other < Tags; other++) begin : gen_pairs
      one_end_per_slot :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          end_i[tag] && end_i[other] |-> end_slot_i[tag] != end_slot_i[other]);
    end
  end
`endif

endmodule
