module m08_merge (
    input  logic [3:0]      valid_i,
    input  logic [3:0]      match_i,
    input  logic [3:0][1:0] resp_i,
    output logic            ack_o,
    output logic [1:0]      resp_o
);
  always_comb begin
    ack_o = 1'b0;
    resp_o = 2'b00;
    for (int unsigned m = 0; m < 4; m++) begin
      if (valid_i[m] && match_i[m]) begin
        ack_o = 1'b1;
        if (resp_i[m] > resp_o) begin
          resp_o = resp_i[m];
        end
      end
    end
  end
endmodule
