module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    output logic [45:0] rdata_out
);

  localparam int unsigned Words = 32;
  localparam int unsigned Bits = 46;

  logic [Bits-1:0] mem_q[Words];

  // enables and mask bits are active high
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // read data holds while ren_in is low. A read of the word written on the same
  // edge is undefined in the macro, so the model returns x to make it visible.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && waddr_in == raddr_in) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem_q[raddr_in];
      end
    end
  end

endmodule
