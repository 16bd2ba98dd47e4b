module tb_crn_fifo_case #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    parameter bit Ram = 1'b0,
    parameter int unsigned CaseId = 0,
    parameter int unsigned Cycles = 20000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned PhaseCycles = 250;
  localparam int unsigned FillCycles = 2 * Depth + 20;
  localparam int unsigned Resets = 3;
  localparam int unsigned MaxErrors = 20;

  logic clear;
  logic push_valid;
  logic push_ready;
  logic [Width-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [Width-1:0] pop_data;
  logic [CountBits-1:0] count;
  logic local_rst_n;
  logic dut_rst_n;

  assign dut_rst_n = rst_ni && local_rst_n;

  crn_fifo #(
      .Width(Width),
      .Depth(Depth),
      .Ram  (Ram)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (dut_rst_n),
      .clear_i     (clear),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  logic [Width-1:0] model[$];

  // coverage counters
  int unsigned pushes;
  int unsigned pops;
  int unsigned both;
  int unsigned full_cycles;
  int unsigned full_to_empty;
  int unsigned clears_nonempty;
  int unsigned stalled_pops;
  bit been_full;

  function automatic logic [Width-1:0] random_data();
    logic [Width-1:0] value = '0;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      value = (value << 32) | Width'($urandom);
    end
    return value;
  endfunction

  task automatic report(string what);
    errors_o++;
    $error("fifo case %0d (Width %0d Depth %0d Ram %0d): %s", CaseId, Width, Depth, Ram, what);
    if (errors_o >= MaxErrors) $fatal(1, "crn_fifo: stopped after %0d errors", errors_o);
  endtask

  initial begin
    int unsigned seed;
    int unsigned phase;
    int unsigned phase_left;
    int unsigned push_percent;
    int unsigned pop_percent;
    int unsigned clear_permille;
    int unsigned resets_done;
    int unsigned reset_left;
    bit sticky_valid;
    bit force_push;

    errors_o = 0;
    done_o = 1'b0;
    local_rst_n = 1'b1;
    clear = 1'b0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    phase = 0;
    phase_left = 0;
    resets_done = 0;
    reset_left = 0;
    force_push = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed * 1000 + CaseId);

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);

      // traffic phases, every third one fills and the next one drains
      if (phase_left == 0) begin
        phase++;
        phase_left = (phase % 3 == 0) ? PhaseCycles : FillCycles;
        case ((phase % 3 == 1) ? 1 : (phase % 3 == 2) ? 2 : $urandom_range(
            0, 5
        ))
          0: begin
            push_percent = 100;
            pop_percent  = 100;
          end
          1: begin
            push_percent = 100;
            pop_percent  = 0;
          end
          2: begin
            push_percent = 0;
            pop_percent  = 100;
          end
          3: begin
            push_percent = 90;
            pop_percent  = 40;
          end
          4: begin
            push_percent = 40;
            pop_percent  = 90;
          end
          default: begin
            push_percent = $urandom_range(10, 100);
            pop_percent  = $urandom_range(10, 100);
          end
        endcase
        clear_permille = ($urandom_range(0, 1) != 0) ? 0 : 5;
        sticky_valid   = $urandom_range(0, 3) != 0;
      end
      phase_left--;

      // resets of this case alone, while it holds entries
      if (reset_left == 0 && resets_done < Resets && model.size() != 0 &&
          cycle >= (resets_done + 1) * Cycles / (Resets + 1)) begin
        local_rst_n = 1'b0;
        resets_done++;
        reset_left = $urandom_range(1, 3);
      end else if (reset_left != 0) begin
        reset_left--;
        if (reset_left == 0) begin
          local_rst_n = 1'b1;
          force_push  = 1'b1;
        end
      end

      if (!rst_ni || !local_rst_n) begin
        model.delete();
        been_full = 1'b0;
        clear = 1'b0;
        push_valid = 1'b0;
        pop_ready = $urandom_range(0, 1) != 0;
        #1;
        if (count !== '0 || pop_valid !== 1'b0) report("not empty in reset");
        continue;
      end

      // stimulus, with a push in the first cycle after a reset
      clear = !force_push && ($urandom_range(0, 999) < clear_permille);
      if (!(sticky_valid && push_valid && !push_ready)) begin
        push_valid = force_push || ($urandom_range(1, 100) <= push_percent);
        push_data  = random_data();
      end
      force_push = 1'b0;
      pop_ready  = $urandom_range(1, 100) <= pop_percent;
      #1;

      // outputs against the model
      if (count !== CountBits'(model.size())) begin
        report($sformatf("count %0d, expected %0d", count, model.size()));
      end
      if (pop_valid !== (model.size() != 0)) begin
        report($sformatf("pop_valid %b with %0d entries", pop_valid, model.size()));
      end
      if (push_ready !== (model.size() < Depth && !clear)) begin
        report($sformatf("push_ready %b with %0d entries, clear %b", push_ready, model.size(), clear
               ));
      end
      if (pop_valid && model.size() != 0 && pop_data !== model[0]) begin
        report($sformatf("pop_data %h, expected %h", pop_data, model[0]));
      end

      // coverage
      if (model.size() == Depth) begin
        full_cycles++;
        been_full = 1'b1;
      end
      if (model.size() == 0 && been_full) begin
        full_to_empty++;
        been_full = 1'b0;
      end
      if (pop_valid && !pop_ready) stalled_pops++;
      if (clear && model.size() != 0) clears_nonempty++;

      // model update
      if (pop_valid && pop_ready && model.size() != 0) begin
        void'(model.pop_front());
        pops++;
      end
      if (clear) model.delete();
      if (push_valid && push_ready) begin
        model.push_back(push_data);
        pushes++;
        if (pop_valid && pop_ready) both++;
      end
    end

    @(negedge clk_i);
    clear = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;

    // every case must have reached its corners
    if (pushes < Cycles / 10 || pops < Cycles / 10) report("too little traffic");
    if (Depth > 1 && both < Cycles / 50) report("too few cycles with push and pop together");
    if (full_cycles < 100 || full_to_empty < 3) report("full and empty were not reached");
    if (clears_nonempty < 3) report("too few clears with entries stored");
    if (stalled_pops < 100) report("too little backpressure");
    if (resets_done < Resets) report("too few resets with entries stored");
    $display(
        "fifo case %0d (Width %0d Depth %0d Ram %0d): %0d pushes, %0d pops, %0d both, %0d full",
        CaseId, Width, Depth, Ram, pushes, pops, both, full_cycles);
    done_o = 1'b1;
  end

endmodule

module tb_crn_fifo;

  localparam int unsigned Cases = 14;
  localparam int unsigned Cycles = 40000;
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

  tb_crn_fifo_case #(
      .Width(8),
      .Depth(1),
      .Ram(1'b0),
      .CaseId(0),
      .Cycles(Cycles)
  ) case_0 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[0]),
      .errors_o(errors[0])
  );
  tb_crn_fifo_case #(
      .Width(16),
      .Depth(2),
      .Ram(1'b0),
      .CaseId(1),
      .Cycles(Cycles)
  ) case_1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[1]),
      .errors_o(errors[1])
  );
  tb_crn_fifo_case #(
      .Width(33),
      .Depth(3),
      .Ram(1'b0),
      .CaseId(2),
      .Cycles(Cycles)
  ) case_2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[2]),
      .errors_o(errors[2])
  );
  tb_crn_fifo_case #(
      .Width(64),
      .Depth(4),
      .Ram(1'b0),
      .CaseId(3),
      .Cycles(Cycles)
  ) case_3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[3]),
      .errors_o(errors[3])
  );
  tb_crn_fifo_case #(
      .Width(13),
      .Depth(5),
      .Ram(1'b0),
      .CaseId(4),
      .Cycles(Cycles)
  ) case_4 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[4]),
      .errors_o(errors[4])
  );
  tb_crn_fifo_case #(
      .Width(1),
      .Depth(8),
      .Ram(1'b0),
      .CaseId(5),
      .Cycles(Cycles)
  ) case_5 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[5]),
      .errors_o(errors[5])
  );
  tb_crn_fifo_case #(
      .Width(8),
      .Depth(1),
      .Ram(1'b1),
      .CaseId(6),
      .Cycles(Cycles)
  ) case_6 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[6]),
      .errors_o(errors[6])
  );
  tb_crn_fifo_case #(
      .Width(16),
      .Depth(2),
      .Ram(1'b1),
      .CaseId(7),
      .Cycles(Cycles)
  ) case_7 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[7]),
      .errors_o(errors[7])
  );
  tb_crn_fifo_case #(
      .Width(24),
      .Depth(3),
      .Ram(1'b1),
      .CaseId(8),
      .Cycles(Cycles)
  ) case_8 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[8]),
      .errors_o(errors[8])
  );
  tb_crn_fifo_case #(
      .Width(64),
      .Depth(8),
      .Ram(1'b1),
      .CaseId(9),
      .Cycles(Cycles)
  ) case_9 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[9]),
      .errors_o(errors[9])
  );
  tb_crn_fifo_case #(
      .Width(40),
      .Depth(17),
      .Ram(1'b1),
      .CaseId(10),
      .Cycles(Cycles)
  ) case_10 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[10]),
      .errors_o(errors[10])
  );
  tb_crn_fifo_case #(
      .Width(96),
      .Depth(64),
      .Ram(1'b1),
      .CaseId(11),
      .Cycles(Cycles)
  ) case_11 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[11]),
      .errors_o(errors[11])
  );
  tb_crn_fifo_case #(
      .Width(512),
      .Depth(24),
      .Ram(1'b1),
      .CaseId(12),
      .Cycles(Cycles)
  ) case_12 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[12]),
      .errors_o(errors[12])
  );
  tb_crn_fifo_case #(
      .Width(70),
      .Depth(300),
      .Ram(1'b1),
      .CaseId(13),
      .Cycles(Cycles)
  ) case_13 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[13]),
      .errors_o(errors[13])
  );

  initial begin
    int total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) $fatal(1, "crn_fifo: %0d errors", total);
    $display("TEST PASSED crn_fifo seed=%0d", seed);
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "crn_fifo: watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
