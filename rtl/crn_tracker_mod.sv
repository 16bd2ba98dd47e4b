module crn_tracker_mod
  import crn_pkg::*;
#(
    parameter crn_cfg_t Cfg = CrnCfgFull,
    parameter int unsigned LimitBits = 20
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                  open_i,
    output logic [ModTagBits-1:0] tag_o,
    output logic                  ready_o,

    input logic                  close_i,
    input logic [ModTagBits-1:0] close_tag_i,

    output logic                  timeout_o,
    output logic [ModTagBits-1:0] timeout_tag_o,

    input logic [LimitBits-1:0] limit_i
);

  localparam int unsigned ModTags = Cfg.mod_tags;
  localparam logic [LimitBits-1:0] AgeMax = '1;

  logic [ModTags-1:0] busy_q;
  logic [ModTags-1:0][LimitBits-1:0] age_q;
  logic [ModTagBits-1:0] next_q;

  logic open;
  logic [ModTags-1:0] open_mask;
  logic [ModTags-1:0] close_mask;
  logic [ModTags-1:0] expire;
  logic [ModTags-1:0] fire_mask;
  logic fire;
  logic [ModTagBits-1:0] fire_tag;
  logic [ModTagBits-1:0] pick;
  logic pick_valid;

  logic timeout_q;
  logic [ModTagBits-1:0] timeout_tag_q;

  // first free tag at or after the rotating pointer, so a tag that just
  // timed out is the last to be handed out again
  always_comb begin
    pick = '0;
    pick_valid = 1'b0;
    for (int k = 2 * ModTags - 1; k >= 0; k--) begin
      if (k >= int'(next_q) && !busy_q[k%ModTags]) begin
        pick = ModTagBits'(k % ModTags);
        pick_valid = 1'b1;
      end
    end
  end

  assign ready_o = pick_valid;
  assign tag_o = pick;
  assign open = open_i && pick_valid;

  // expiry, lowest tag first, one a cycle
  always_comb begin
    fire = 1'b0;
    fire_tag = '0;
    for (int k = ModTags - 1; k >= 0; k--) begin
      open_mask[k] = open && (pick == ModTagBits'(k));
      close_mask[k] = close_i && (close_tag_i == ModTagBits'(k)) && busy_q[k];
      expire[k] = busy_q[k] && !close_mask[k] && (limit_i != '0) && (age_q[k] >= limit_i);
      if (expire[k]) begin
        fire = 1'b1;
        fire_tag = ModTagBits'(k);
      end
    end
    for (int unsigned k = 0; k < ModTags; k++) begin
      fire_mask[k] = fire && (fire_tag == ModTagBits'(k));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      age_q <= '0;
      next_q <= '0;
      timeout_q <= 1'b0;
      timeout_tag_q <= '0;
    end else begin
      busy_q <= (busy_q & ~close_mask & ~fire_mask) | open_mask;
      for (int unsigned k = 0; k < ModTags; k++) begin
        if (open_mask[k]) begin
          age_q[k] <= LimitBits'(1);
        end else if (age_q[k] != AgeMax) begin
          age_q[k] <= age_q[k] + 1'b1;
        end
      end
      if (open) begin
        next_q <= (pick == ModTagBits'(ModTags - 1)) ? '0 : pick + 1'b1;
      end
      timeout_q <= fire;
      timeout_tag_q <= fire_tag;
    end
  end

  assign timeout_o = timeout_q;
  assign timeout_tag_o = timeout_tag_q;

`ifndef SYNTHESIS
  initial begin
    assert (ModTags >= 1 && ModTags <= 2 ** ModTagBits)
    else $fatal(1, "module tag count does not fit the tag number");
  end

  open_takes_free_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open |->
      (busy_q & (ModTags'(1) << pick)) == '0);
  timeout_frees_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout_o |->
      (busy_q & (ModTags'(1) << timeout_tag_o)) == '0);
  ready_means_free_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o == !(&busy_q));
  pointer_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(next_q) < ModTags);
`endif

endmodule
