module crn_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 512,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  logic [   Width-1:0] wdata_i,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    output logic [   Width-1:0] rdata_o
);

  // arrays up to this size stay in flops in every build
`ifdef CRN_RAM_MACRO
  localparam int unsigned FlopBitsMax = 4096;
  localparam bit UseMacro = (Depth * Width) > FlopBitsMax;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : gen_macro
    // tile geometry
    localparam int unsigned MacroDepth = (Depth > 64) ? 128 : (Depth > 32) ? 64 : 32;
    localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
    localparam int unsigned MacroAddrBits = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned TileAddrBits = MacroAddrBits + RowBits;
    localparam int unsigned TileWidth = Cols * MacroWidth;

    logic [TileAddrBits-1:0] waddr_tile;
    logic [TileAddrBits-1:0] raddr_tile;
    logic [RowBits-1:0] write_row;
    logic [RowBits-1:0] read_row;
    logic [RowBits-1:0] read_row_q;
    logic [Rows-1:0] row_we;
    logic [Rows-1:0] row_re;
    logic [TileWidth-1:0] wdata_tile;
    logic [TileWidth-1:0] wmask_tile;
    logic [TileWidth-1:0] row_rdata[Rows];
    logic [TileWidth-1:0] rdata_tile;

    // row decode
    assign waddr_tile = TileAddrBits'(waddr_i);
    assign raddr_tile = TileAddrBits'(raddr_i);
    assign write_row  = waddr_tile[TileAddrBits-1-:RowBits];
    assign read_row   = raddr_tile[TileAddrBits-1-:RowBits];

    always_comb begin
      for (int unsigned row = 0; row < Rows; row++) begin
        row_we[row] = we_i && (write_row == RowBits'(row));
        row_re[row] = re_i && (read_row == RowBits'(row));
      end
    end

    // padding columns are never written
    assign wdata_tile = TileWidth'(wdata_i);
    assign wmask_tile = TileWidth'({Width{1'b1}});

    for (genvar row = 0; row < Rows; row++) begin : gen_row
      for (genvar col = 0; col < Cols; col++) begin : gen_col
        if (MacroDepth == 128) begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .wen_in   (row_we[row]),
              .ren_in   (row_re[row]),
              .raddr_in (raddr_tile[MacroAddrBits-1:0]),
              .waddr_in (waddr_tile[MacroAddrBits-1:0]),
              .wdata_in (wdata_tile[col*MacroWidth+:MacroWidth]),
              .wmask_in (wmask_tile[col*MacroWidth+:MacroWidth]),
              .rdata_out(row_rdata[row][col*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 64) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .wen_in   (row_we[row]),
              .ren_in   (row_re[row]),
              .raddr_in (raddr_tile[MacroAddrBits-1:0]),
              .waddr_in (waddr_tile[MacroAddrBits-1:0]),
              .wdata_in (wdata_tile[col*MacroWidth+:MacroWidth]),
              .wmask_in (wmask_tile[col*MacroWidth+:MacroWidth]),
              .rdata_out(row_rdata[row][col*MacroWidth+:MacroWidth])
          );
        end else begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .wen_in   (row_we[row]),
              .ren_in   (row_re[row]),
              .raddr_in (raddr_tile[MacroAddrBits-1:0]),
              .waddr_in (waddr_tile[MacroAddrBits-1:0]),
              .wdata_in (wdata_tile[col*MacroWidth+:MacroWidth]),
              .wmask_in (wmask_tile[col*MacroWidth+:MacroWidth]),
              .rdata_out(row_rdata[row][col*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // the macros hold their read data, so the row select only moves on a read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (re_i) begin
        read_row_q <= read_row;
      end
    end

    always_comb begin
      rdata_tile = row_rdata[0];
      for (int unsigned row = 1; row < Rows; row++) begin
        if (read_row_q == RowBits'(row)) begin
          rdata_tile = row_rdata[row];
        end
      end
    end

    assign rdata_o = rdata_tile[Width-1:0];

    if (TileWidth > Width) begin : gen_pad
      logic unused_pad;
      assign unused_pad = ^rdata_tile[TileWidth-1:Width];
    end

  end else begin : gen_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  write_addr_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> 32'(waddr_i) < Depth);
  read_addr_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> 32'(raddr_i) < Depth);
  no_read_of_written_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(we_i && re_i && waddr_i == raddr_i));
  enables_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({we_i, re_i}));
`endif

endmodule
