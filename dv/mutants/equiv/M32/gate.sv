module m32_msg_fifo (
    input  logic                                        clk_i,
    input  logic                                        clear_i,
    input  logic                                        push_valid_i,
    output logic                                        push_ready_o,
    input  logic [$bits(crn_pkg::crn_ctl_msg_t)-1:0] push_data_i,
    output logic                                        pop_valid_o,
    input  logic                                        pop_ready_i,
    output logic [$bits(crn_pkg::crn_ctl_msg_t)-1:0] pop_data_o,
    output logic [                                 1:0] count_o
);

  localparam int unsigned Width = $bits(crn_pkg::crn_ctl_msg_t);

  // reset in the first cycle only
  logic gate_rst_n;
  logic gate_started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    gate_started_q <= 1'b1;
  end

  assign gate_rst_n = gate_started_q;

  logic [Width-1:0] gate_data;

  crn_fifo #(
      .Width(Width),
      .Depth(2),
      .Ram  (1'b1)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (gate_rst_n),
      .clear_i     (clear_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready_o),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid_o),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (gate_data),
      .count_o     (count_o)
  );

  // data counts only while it is offered
  assign pop_data_o = pop_valid_o ? gate_data : '0;

endmodule
