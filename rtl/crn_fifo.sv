module crn_fifo #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 4,
    parameter bit Ram = 1'b0,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic                 push_valid_i,
    output logic                 push_ready_o,
    input  logic [    Width-1:0] push_data_i,
    output logic                 pop_valid_o,
    input  logic                 pop_ready_i,
    output logic [    Width-1:0] pop_data_o,
    output logic [CountBits-1:0] count_o
);

  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [CountBits-1:0] Full = CountBits'(Depth);
  localparam logic [PtrBits-1:0] LastSlot = PtrBits'(Depth - 1);

  logic push;
  logic pop;
  logic [CountBits-1:0] count_q;

  // handshakes
  assign push_ready_o = (count_q != Full) && !clear_i;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign count_o = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  if (!Ram) begin : gen_flops
    logic [Width-1:0] data_q[Depth];
    logic [PtrBits-1:0] write_ptr_q;
    logic [PtrBits-1:0] read_ptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
      end else if (clear_i) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
      end else begin
        if (push) begin
          write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
        end
        if (pop) begin
          read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        data_q[write_ptr_q] <= push_data_i;
      end
    end

    assign pop_valid_o = (count_q != '0);

    // and-or select, never reads past the last slot of an odd depth
    always_comb begin
      pop_data_o = '0;
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        pop_data_o |= data_q[slot] & {Width{read_ptr_q == PtrBits'(slot)}};
      end
    end

  end else begin : gen_ram
    // Entries leave the RAM through a two-entry prefetch buffer, which hides the read
    // latency. A push goes straight to the prefetch buffer while the RAM holds nothing,
    // so both versions show a push on the next cycle.
    localparam int unsigned PrefetchDepth = 2;

    logic [PtrBits-1:0] ram_write_ptr_q;
    logic [PtrBits-1:0] ram_read_ptr_q;
    logic [CountBits-1:0] ram_count_q;
    logic read_pending_q;
    logic ram_write;
    logic ram_read;
    logic [Width-1:0] ram_rdata;

    logic [Width-1:0] prefetch_q[PrefetchDepth];
    logic prefetch_head_q;
    logic [1:0] prefetch_count_q;
    logic [1:0] prefetch_kept;
    logic prefetch_slot;
    logic bypass;

    // steering
    assign prefetch_kept = prefetch_count_q - {1'b0, pop};
    assign bypass = push && (ram_count_q == '0) && (prefetch_kept + {1'b0, read_pending_q} < 2'd2);
    assign ram_write = push && !bypass;
    assign ram_read = (ram_count_q != '0) && (prefetch_kept + {1'b0, read_pending_q} < 2'd2);

    crn_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (ram_write),
        .waddr_i(ram_write_ptr_q),
        .wdata_i(push_data_i),
        .re_i   (ram_read),
        .raddr_i(ram_read_ptr_q),
        .rdata_o(ram_rdata)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_write_ptr_q  <= '0;
        ram_read_ptr_q   <= '0;
        ram_count_q      <= '0;
        read_pending_q   <= 1'b0;
        prefetch_head_q  <= 1'b0;
        prefetch_count_q <= '0;
      end else if (clear_i) begin
        ram_write_ptr_q  <= '0;
        ram_read_ptr_q   <= '0;
        ram_count_q      <= '0;
        read_pending_q   <= 1'b0;
        prefetch_head_q  <= 1'b0;
        prefetch_count_q <= '0;
      end else begin
        if (ram_write) begin
          ram_write_ptr_q <= (ram_write_ptr_q == LastSlot) ? '0 : ram_write_ptr_q + 1'b1;
        end
        if (ram_read) begin
          ram_read_ptr_q <= (ram_read_ptr_q == LastSlot) ? '0 : ram_read_ptr_q + 1'b1;
        end
        if (ram_write != ram_read) begin
          ram_count_q <= ram_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
        end
        read_pending_q   <= ram_read;
        prefetch_head_q  <= prefetch_head_q ^ pop;
        prefetch_count_q <= prefetch_kept + {1'b0, read_pending_q} + {1'b0, bypass};
      end
    end

    // read data lands first, a bypassed push behind it
    assign prefetch_slot = prefetch_head_q ^ prefetch_count_q[0];

    always_ff @(posedge clk_i) begin
      if (read_pending_q) begin
        prefetch_q[prefetch_slot] <= ram_rdata;
      end
      if (bypass) begin
        prefetch_q[prefetch_slot^read_pending_q] <= push_data_i;
      end
    end

    assign pop_valid_o = (prefetch_count_q != '0);
    assign pop_data_o  = prefetch_q[prefetch_head_q];

`ifndef SYNTHESIS
    prefetch_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) prefetch_count_q <= 2'(PrefetchDepth));
    entries_accounted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(count_q) == 32'(ram_count_q) + 32'(read_pending_q) + 32'(prefetch_count_q));
    ram_empty_behind_prefetch :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (prefetch_count_q == '0) |-> (ram_count_q == '0) && !read_pending_q);
    ram_write_has_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ram_write |-> ram_count_q != Full);
`endif
  end

`ifndef SYNTHESIS
  count_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Depth);
  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q != Full);
  no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0);
  valid_follows_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o == (count_q != '0));
  pop_held_while_stalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_valid_o && !pop_ready_i && !clear_i |=> pop_valid_o && $stable(
      pop_data_o
  ));
  handshakes_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {clear_i, push_valid_i, pop_ready_i}
  ));
`endif

endmodule
