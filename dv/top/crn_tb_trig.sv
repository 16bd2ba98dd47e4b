module crn_tb_trig (
    input logic clk_i,
    input logic rst_ni,
    output logic trig_valid_o,
    output logic [63:0] trig_event_o
);
  import crn_tb_pkg::*;

  int count = 0;
  longint unsigned fired_at[$];
  logic [63:0] fired_ts[$];
  int pending = 0;
  int spacing = 0;
  int wait_left = 0;
  longint unsigned ts_base = 64'h0000_1234_0000_0000;

  // triggers placed by the cycle in which the switch samples them
  logic [63:0] placed[longint unsigned];

  // request n triggers, at least `gap` cycles apart (0 is back to back)
  function automatic void fire(int n, int gap = 0);
    pending += n;
    spacing = gap;
  endfunction

  // one trigger sampled in cycle `at` with event `ts`, unless one is placed there already
  function automatic void fire_at(longint unsigned at, logic [63:0] ts);
    if (at <= cycle + 1) tb_fail($sformatf("trigger placed for cycle %0d in cycle %0d", at, cycle));
    else if (!placed.exists(at)) placed[at] = ts;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    longint unsigned missed;
    if (!rst_ni) begin
      trig_valid_o <= 1'b0;
      trig_event_o <= '0;
      count = 0;
      pending = 0;
      wait_left = 0;
      fired_at.delete();
      fired_ts.delete();
      placed.delete();
    end else if (placed.exists(cycle + 1) || (pending > 0 && wait_left == 0)) begin
      logic [63:0] ts;
      if (placed.exists(cycle + 1)) begin
        ts = placed[cycle+1];
        placed.delete(cycle + 1);
      end else begin
        ts = ts_base + cycle * 4 + 64'(crn_model_hash(count, 77) & 3);
        pending--;
        wait_left = spacing;
      end
      trig_valid_o <= 1'b1;
      trig_event_o <= ts;
      fired_at.push_back(cycle + 1);
      fired_ts.push_back(ts);
      count++;
    end else begin
      trig_valid_o <= 1'b0;
      trig_event_o <= '0;
      if (wait_left > 0) wait_left--;
    end
    if (rst_ni && placed.first(missed) && missed <= cycle + 1) begin
      tb_fail($sformatf("trigger placed for cycle %0d was not sent", missed));
      placed.delete(missed);
    end
  end

endmodule
