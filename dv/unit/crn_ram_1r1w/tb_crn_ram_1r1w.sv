module tb_crn_ram_1r1w_case #(
    parameter int unsigned Depth  = 16,
    parameter int unsigned Width  = 8,
    parameter int unsigned CaseId = 0,
    parameter int unsigned Cycles = 10000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned Resets = 2;

  logic we;
  logic [AddrBits-1:0] waddr;
  logic [Width-1:0] wdata;
  logic re;
  logic [AddrBits-1:0] raddr;
  logic [Width-1:0] rdata;
  logic local_rst_n;
  logic dut_rst_n;

  assign dut_rst_n = rst_ni && local_rst_n;

  crn_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) dut (
      .clk_i  (clk_i),
      .rst_ni (dut_rst_n),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // reference array, with a flag for words written since the start
  logic [Width-1:0] model[Depth];
  bit written[Depth];

  // coverage counters
  int unsigned checked_reads;
  int unsigned reads_after_write;
  int unsigned held_cycles;
  int unsigned held_over_write;
  int unsigned reads_after_reset;

  function automatic logic [Width-1:0] random_data();
    logic [Width-1:0] value = '0;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      value = (value << 32) | Width'($urandom);
    end
    return value;
  endfunction

  function automatic logic [AddrBits-1:0] random_addr(logic [AddrBits-1:0] near);
    case ($urandom_range(
        0, 3
    ))
      0: return near;
      1: return AddrBits'((32'(near) + 1) % Depth);
      default: return AddrBits'($urandom_range(0, Depth - 1));
    endcase
  endfunction

  task automatic report(string what);
    errors_o++;
    $error("ram case %0d (Depth %0d Width %0d): %s", CaseId, Depth, Width, what);
    if (errors_o >= MaxErrors) $fatal(1, "crn_ram_1r1w: stopped after %0d errors", errors_o);
  endtask

  initial begin
    int unsigned seed;
    int unsigned write_percent;
    int unsigned read_percent;
    int unsigned resets_done;
    int unsigned reset_left;
    logic [AddrBits-1:0] last_waddr;
    logic [Width-1:0] expected;
    bit expected_known;
    bit last_we;
    bit last_re;
    bit force_access;

    errors_o = 0;
    done_o = 1'b0;
    local_rst_n = 1'b1;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    last_waddr = '0;
    expected_known = 1'b0;
    last_we = 1'b0;
    last_re = 1'b0;
    force_access = 1'b0;
    resets_done = 0;
    reset_left = 0;
    write_percent = 50;
    read_percent = 50;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed * 1000 + CaseId);

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);

      // read data of the last read, held until the next one
      if (expected_known) begin
        if (rdata !== expected) begin
          report($sformatf("read data %h, expected %h", rdata, expected));
        end else if (last_re) begin
          checked_reads++;
        end else begin
          held_cycles++;
          if (last_we) held_over_write++;
        end
      end

      if (cycle % 500 == 0) begin
        write_percent = $urandom_range(10, 100);
        read_percent  = $urandom_range(10, 100);
      end

      // resets of this case alone; the contents survive them
      if (reset_left == 0 && resets_done < Resets &&
          cycle >= (resets_done + 1) * Cycles / (Resets + 1)) begin
        local_rst_n = 1'b0;
        resets_done++;
        reset_left = $urandom_range(1, 3);
      end else if (reset_left != 0) begin
        reset_left--;
        if (reset_left == 0) begin
          local_rst_n  = 1'b1;
          force_access = 1'b1;
        end
      end

      if (!rst_ni || !local_rst_n) begin
        we = 1'b0;
        re = 1'b0;
        last_we = 1'b0;
        last_re = 1'b0;
        expected_known = 1'b0;
        continue;
      end

      // stimulus, reads often aim at the word written last cycle
      we = $urandom_range(1, 100) <= write_percent;
      waddr = random_addr(last_waddr);
      wdata = random_data();
      re = $urandom_range(1, 100) <= read_percent;
      raddr = random_addr(last_waddr);
      if (we && re && waddr == raddr) begin
        if ($urandom_range(0, 1) != 0) we = 1'b0;
        else re = 1'b0;
      end

      // first cycle after a reset reads the word written last before it
      if (force_access) begin
        re = 1'b1;
        raddr = last_waddr;
        we = Depth > 1;
        waddr = AddrBits'((32'(last_waddr) + 1) % Depth);
        force_access = 1'b0;
        reads_after_reset++;
      end

      // model
      if (re) begin
        expected = model[raddr];
        expected_known = written[raddr];
        if (last_we && raddr == last_waddr) reads_after_write++;
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
        last_waddr     = waddr;
      end
      last_we = we;
      last_re = re;
    end

    @(negedge clk_i);
    we = 1'b0;
    re = 1'b0;

    if (checked_reads < Cycles / 10) report("too few reads checked");
    if (reads_after_reset < Resets) report("no read in the first cycle after a reset");
    if (reads_after_write < Cycles / 100) report("too few reads right after a write");
    if (held_cycles < Cycles / 20 || held_over_write < Cycles / 100) begin
      report("read data was not checked while held");
    end
    $display("ram case %0d (Depth %0d Width %0d): %0d reads, %0d after a write, %0d held", CaseId,
             Depth, Width, checked_reads, reads_after_write, held_cycles);
    done_o = 1'b1;
  end

endmodule

module tb_crn_ram_1r1w;

  localparam int unsigned Cases = 11;
  localparam int unsigned Cycles = 30000;
  localparam int unsigned WatchdogCycles = Cycles + 1000;

  logic clk;
  logic rst_n;
  logic [Cases-1:0] done;
  int errors[Cases];
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  end

  // sizes of the design, and each macro tiling with and without padding
  tb_crn_ram_1r1w_case #(
      .Depth (256),
      .Width (512),
      .CaseId(0),
      .Cycles(Cycles)
  ) case_0 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[0]),
      .errors_o(errors[0])
  );
  tb_crn_ram_1r1w_case #(
      .Depth (512),
      .Width (512),
      .CaseId(1),
      .Cycles(Cycles)
  ) case_1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[1]),
      .errors_o(errors[1])
  );
  tb_crn_ram_1r1w_case #(
      .Depth (300),
      .Width (70),
      .CaseId(2),
      .Cycles(Cycles)
  ) case_2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[2]),
      .errors_o(errors[2])
  );
  tb_crn_ram_1r1w_case #(
      .Depth (100),
      .Width (64),
      .CaseId(3),
      .Cycles(Cycles)
  ) case_3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[3]),
      .errors_o(errors[3])
  );
  tb_crn_ram_1r1w_case #(
      .Depth (40),
      .Width (128),
      .CaseId(4),
      .Cycles(Cycles)
  ) case_4 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[4]),
      .errors_o(errors[4])
  );
  tb_crn_ram_1r1w_case #(
      .Depth (24),
      .Width (200),
      .CaseId(5),
      .Cycles(Cycles)
  ) case_5 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[5]),
      .errors_o(errors[5])
  );
  tb_crn_ram_1r1w_case #(
      .Depth (16),
      .Width (512),
      .CaseId(6),
      .Cycles(Cycles)
  ) case_6 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[6]),
      .errors_o(errors[6])
  );
  tb_crn_ram_1r1w_case #(
      .Depth (64),
      .Width (64),
      .CaseId(7),
      .Cycles(Cycles)
  ) case_7 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[7]),
      .errors_o(errors[7])
  );
  tb_crn_ram_1r1w_case #(
      .Depth (16),
      .Width (64),
      .CaseId(8),
      .Cycles(Cycles)
  ) case_8 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[8]),
      .errors_o(errors[8])
  );
  tb_crn_ram_1r1w_case #(
      .Depth (1),
      .Width (8),
      .CaseId(9),
      .Cycles(Cycles)
  ) case_9 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[9]),
      .errors_o(errors[9])
  );
  tb_crn_ram_1r1w_case #(
      .Depth (5),
      .Width (1),
      .CaseId(10),
      .Cycles(Cycles)
  ) case_10 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[10]),
      .errors_o(errors[10])
  );

  initial begin
    int total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) $fatal(1, "crn_ram_1r1w: %0d errors", total);
    $display("TEST PASSED crn_ram_1r1w seed=%0d", seed);
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "crn_ram_1r1w: watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
