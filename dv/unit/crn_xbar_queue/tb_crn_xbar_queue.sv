module tb_crn_xbar_queue;
  import crn_pkg::*;

  // the reduced sizes of the formal runs and layout, or the shipped ones
`ifdef CRN_TB_REDUCED
  localparam crn_cfg_t Cfg = CrnCfgReduced;
`else
  localparam crn_cfg_t Cfg = CrnCfgFull;
`endif
  localparam int Reqs = Cfg.req_ports;
  localparam int Ports = Cfg.mem_ports;
  localparam int CellBeats = Cfg.wbuf_cell_beats;
  localparam int Cells = Cfg.wbuf_bank_beats / CellBeats;
  localparam int MinCells = (MaxBurstBeats + 2 * CellBeats - 2) / CellBeats;
  localparam int InputBeats = 2;
  localparam bit Large = Cells >= 64;
  localparam int OtherQuota = Large ? 200 : CellBeats * ((Cells - 6) / 2);
  localparam int FrontLimit = 4000;
  localparam int MaxErrors = 20;
  localparam int WatchdogCycles = 150000;

  typedef struct {
    int port;
    crn_w_t beat;
  } wdat_s;

  typedef struct {
    int port;
    crn_mem_cmd_t cmd;
    longint need;
  } voq_s;

  typedef struct {
    crn_mem_cmd_t cmd;
    longint pushed;
  } entry_s;

  typedef crn_w_t burst_t[$];

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  int unsigned seed;

  // dut ports
  logic [Reqs-1:0] voq_valid;
  logic [Reqs-1:0][MemPortBits-1:0] voq_port;
  crn_mem_cmd_t [Reqs-1:0] voq_cmd;
  logic [Reqs-1:0] voq_ready;
  logic [Reqs-1:0] wdat_valid;
  logic [Reqs-1:0][MemPortBits-1:0] wdat_port;
  crn_w_t [Reqs-1:0] wdat;
  logic [Reqs-1:0] wdat_ready;
  logic [Ports-1:0][Reqs-1:0] head_valid;
  crn_mem_cmd_t [Ports-1:0][Reqs-1:0] head_cmd;
  logic [Ports-1:0][Reqs-1:0] pop;
  logic [Ports-1:0] wb_valid;
  crn_w_t [Ports-1:0] wb;
  logic [Ports-1:0] wb_ready;
  crn_sw_cfg_t sw_cfg;
  logic [Reqs-1:0] req_fence;
  logic [Reqs-1:0] req_clear;
  logic [Reqs-1:0] req_quiet;

  crn_xbar_queue #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .voq_valid_i (voq_valid),
      .voq_port_i  (voq_port),
      .voq_cmd_i   (voq_cmd),
      .voq_ready_o (voq_ready),
      .wdat_valid_i(wdat_valid),
      .wdat_port_i (wdat_port),
      .wdat_i      (wdat),
      .wdat_ready_o(wdat_ready),
      .head_valid_o(head_valid),
      .head_cmd_o  (head_cmd),
      .pop_i       (pop),
      .wb_valid_o  (wb_valid),
      .wb_o        (wb),
      .wb_ready_i  (wb_ready),
      .req_fence_i (req_fence),
      .req_clear_i (req_clear),
      .req_quiet_o (req_quiet),
      .sw_cfg_i    (sw_cfg)
  );

  // requester generators
  wdat_s wdat_queue[Reqs][$];
  voq_s voq_queue[Reqs][$];
  longint generated[Reqs];
  longint accepted[Reqs];
  bit wdat_taken[Reqs];
  bit voq_taken[Reqs];
  bit gen_on[Reqs];
  int write_percent[Reqs];
  int valid_percent[Reqs];
  int port_mask[Reqs];
  int len_min[Reqs];
  int len_max[Reqs];

  // scheduler and bridge models
  int pop_percent[Ports];
  int ready_percent[Ports];
  bit hold[Reqs][Ports];
  bit paced;
  longint busy_until[Ports];

  // reference model
  entry_s voq_model[Reqs][Ports][$];
  burst_t open_burst[Reqs][Ports];
  burst_t done_bursts[Reqs][Ports][$];
  crn_w_t wb_expect[Ports][$];
  longint front_since[Reqs][Ports];
  int streams_open[Ports];

  // statistics
  longint n_beats_in;
  longint n_beats_out;
  longint n_reads;
  longint n_writes;
  longint port_beats[Ports];
  longint req_accepted_port[Reqs][Ports];
  // beats stored per requester and bank since the last reset, for the cell count
  longint bank_beats[Reqs][Ports];
  int n_resets;
  int n_quota_checks;
  int n_rate_checks;

  task automatic fail(string what);
    errors++;
    $error("tb_crn_xbar_queue cycle %0d: %s", cycle, what);
    if (errors >= MaxErrors) $fatal(1, "tb_crn_xbar_queue: stopped after %0d errors", errors);
  endtask

  function automatic crn_w_t random_beat();
    crn_w_t beat;
    for (int i = 0; i < DataBits / 32; i++) beat.data[i*32+:32] = $urandom;
    for (int i = 0; i < StrbBits / 32; i++) beat.strb[i*32+:32] = $urandom;
    beat.last = 1'b0;
    return beat;
  endfunction

  function automatic int pick_port(int r);
    int ports[$];
    for (int m = 0; m < Ports; m++) if (port_mask[r][m]) ports.push_back(m);
    return ports[$urandom_range(0, ports.size()-1)];
  endfunction

  function automatic int limit_cells(int quota);
    int cells = quota / CellBeats;
    if (quota == 0 || cells >= Cells) return Cells;
    if (cells < MinCells) return MinCells;
    return cells;
  endfunction

  task automatic clear_model();
    // stimulus from before the reset is withdrawn with it
    voq_valid = '0;
    wdat_valid = '0;
    pop = '0;
    for (int r = 0; r < Reqs; r++) begin
      wdat_queue[r].delete();
      voq_queue[r].delete();
      generated[r]  = 0;
      accepted[r]   = 0;
      wdat_taken[r] = 0;
      voq_taken[r]  = 0;
      for (int m = 0; m < Ports; m++) begin
        voq_model[r][m].delete();
        open_burst[r][m].delete();
        done_bursts[r][m].delete();
        front_since[r][m] = cycle;
        bank_beats[r][m]  = 0;
      end
    end
    for (int m = 0; m < Ports; m++) begin
      wb_expect[m].delete();
      streams_open[m] = 0;
      busy_until[m]   = 0;
    end
  endtask

  function automatic bit model_empty();
    for (int m = 0; m < Ports; m++) begin
      if (wb_expect[m].size() != 0) return 0;
      for (int r = 0; r < Reqs; r++) begin
        if (voq_model[r][m].size() != 0 || open_burst[r][m].size() != 0) return 0;
        if (done_bursts[r][m].size() != 0) return 0;
      end
    end
    for (int r = 0; r < Reqs; r++) begin
      if (wdat_queue[r].size() != 0 || voq_queue[r].size() != 0) return 0;
    end
    return 1;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // stimulus, on the falling edge

  task automatic generate_jobs(int r);
    while (gen_on[r] && wdat_queue[r].size() < 40 && voq_queue[r].size() < 64) begin
      voq_s job;
      int   len = $urandom_range(len_min[r], len_max[r]);
      job.port = pick_port(r);
      job.cmd = '0;
      job.cmd.requester = ReqBits'(r);
      job.cmd.tag = TagBits'($urandom);
      job.cmd.addr = {6'($urandom), 32'($urandom)};
      job.cmd.len = BurstLenBits'(len - 1);
      job.cmd.write = $urandom_range(0, 99) < write_percent[r];
      if (job.cmd.write) begin
        for (int i = 0; i < len; i++) begin
          wdat_s item;
          item.port = job.port;
          item.beat = random_beat();
          item.beat.last = (i == len - 1);
          wdat_queue[r].push_back(item);
        end
        generated[r] += longint'(len);
      end
      job.need = generated[r];
      voq_queue[r].push_back(job);
    end
  endtask

  task automatic drive_requesters();
    for (int r = 0; r < Reqs; r++) begin
      generate_jobs(r);
      // write data, held until taken
      if (wdat_taken[r]) begin
        void'(wdat_queue[r].pop_front());
        wdat_valid[r] = 1'b0;
      end
      wdat_taken[r] = 0;
      if (!wdat_valid[r] && wdat_queue[r].size() != 0 && $urandom_range(
              0, 99
          ) < valid_percent[r]) begin
        wdat_valid[r] = 1'b1;
        wdat_port[r] = MemPortBits'(wdat_queue[r][0].port);
        wdat[r] = wdat_queue[r][0].beat;
      end
      // commands, each after its data
      if (voq_taken[r]) begin
        void'(voq_queue[r].pop_front());
        voq_valid[r] = 1'b0;
      end
      voq_taken[r] = 0;
      if (!voq_valid[r] && voq_queue[r].size() != 0 && accepted[r] >= voq_queue[r][0].need &&
          $urandom_range(
              0, 99
          ) < valid_percent[r]) begin
        voq_valid[r] = 1'b1;
        voq_port[r]  = MemPortBits'(voq_queue[r][0].port);
        voq_cmd[r]   = voq_queue[r][0].cmd;
      end
    end
  endtask

  task automatic drive_scheduler();
    for (int m = 0; m < Ports; m++) begin
      int candidates[$];
      pop[m] = '0;
      for (int r = 0; r < Reqs; r++) if (head_valid[m][r] && !hold[r][m]) candidates.push_back(r);
      if (candidates.size() != 0 && $urandom_range(
              0, 99
          ) < pop_percent[m] && (!paced || cycle + 1 >= busy_until[m])) begin
        int r = candidates[$urandom_range(0, candidates.size()-1)];
        pop[m][r] = 1'b1;
        busy_until[m] = cycle + 2 + longint'(head_cmd[m][r].len);
      end
      wb_ready[m] = $urandom_range(0, 99) < ready_percent[m];
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      voq_valid = '0;
      wdat_valid = '0;
      pop = '0;
      wb_ready = '0;
    end else begin
      drive_requesters();
      drive_scheduler();
    end
  end

  // scoreboard, on the rising edge

  task automatic take_inputs();
    for (int r = 0; r < Reqs; r++) begin
      if (wdat_valid[r] && wdat_ready[r]) begin
        int m = int'(wdat_port[r]);
        open_burst[r][m].push_back(wdat[r]);
        if (wdat[r].last) begin
          done_bursts[r][m].push_back(open_burst[r][m]);
          open_burst[r][m].delete();
        end
        accepted[r]++;
        req_accepted_port[r][m]++;
        bank_beats[r][m]++;
        wdat_taken[r] = 1;
        n_beats_in++;
      end
      if (voq_valid[r] && voq_ready[r]) begin
        int m = int'(voq_port[r]);
        entry_s entry;
        entry.cmd = voq_cmd[r];
        entry.pushed = cycle;
        if (voq_model[r][m].size() == 0) front_since[r][m] = cycle + 1;
        voq_model[r][m].push_back(entry);
        voq_taken[r] = 1;
      end
    end
  endtask

  task automatic check_heads();
    for (int m = 0; m < Ports; m++) begin
      for (int r = 0; r < Reqs; r++) begin
        if (head_valid[m][r] === 1'b1) begin
          if (voq_model[r][m].size() == 0) begin
            fail($sformatf("head %0d of port %0d valid with its queue empty", r, m));
          end else if (head_cmd[m][r] !== voq_model[r][m][0].cmd) begin
            fail($sformatf("head %0d of port %0d is not the oldest command", r, m));
          end else if (head_cmd[m][r].write && done_bursts[r][m].size() == 0) begin
            fail($sformatf("write head %0d of port %0d valid before its data was taken", r, m));
          end
        end else if (head_valid[m][r] !== 1'b0) begin
          fail("head_valid_o unknown");
        end else if (voq_model[r][m].size() != 0 && !voq_model[r][m][0].cmd.write &&
                     cycle > voq_model[r][m][0].pushed && cycle >= front_since[r][m]) begin
          fail($sformatf("read head %0d of port %0d not offered", r, m));
        end
        if (voq_model[r][m].size() != 0 && !hold[r][m] && cycle > front_since[r][m] + longint'(FrontLimit)) begin
          fail($sformatf("head %0d of port %0d waited %0d cycles", r, m, FrontLimit));
          front_since[r][m] = cycle;
        end
      end
    end
  endtask

  task automatic take_pops();
    for (int m = 0; m < Ports; m++) begin
      for (int r = 0; r < Reqs; r++) begin
        if (pop[m][r]) begin
          entry_s entry;
          if (voq_model[r][m].size() == 0) begin
            fail("pop of an empty queue");
            continue;
          end
          entry = voq_model[r][m].pop_front();
          front_since[r][m] = cycle + 1;
          if (entry.cmd.write) begin
            burst_t burst;
            n_writes++;
            if (done_bursts[r][m].size() == 0) begin
              fail("write popped without its data");
              continue;
            end
            burst = done_bursts[r][m].pop_front();
            if (burst.size() != int'(entry.cmd.len) + 1) begin
              fail(
                  $sformatf(
                  "burst of %0d beats under a command of %0d", burst.size(), int'(entry.cmd.len) + 1
                  ));
            end
            foreach (burst[i]) wb_expect[m].push_back(burst[i]);
            streams_open[m]++;
          end else begin
            n_reads++;
          end
        end
      end
    end
  endtask

  task automatic check_write_data();
    for (int m = 0; m < Ports; m++) begin
      if (wb_valid[m] === 1'b1 && wb_ready[m]) begin
        crn_w_t expected;
        if (wb_expect[m].size() == 0) begin
          fail($sformatf("write data on port %0d with no write popped", m));
          continue;
        end
        expected = wb_expect[m].pop_front();
        if (wb[m] !== expected) begin
          fail($sformatf(
               "write data on port %0d differs (last %b, expected %b)", m, wb[m].last, expected.last
               ));
        end
        if (expected.last) streams_open[m]--;
        n_beats_out++;
        port_beats[m]++;
      end else if (wb_valid[m] !== 1'b0 && wb_valid[m] !== 1'b1) begin
        fail("wb_valid_o unknown");
      end
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_model();
    end else begin
      cycle++;
      check_heads();
      check_write_data();
      take_pops();
      take_inputs();
    end
  end

  always @(posedge clk) begin
    if (!rst_n && (wb_valid !== '0 || head_valid !== '0)) fail("output valid during reset");
  end

  // test sequence

  task automatic traffic(int r, int writes, int valid, int mask, int lmin, int lmax);
    gen_on[r] = 1;
    write_percent[r] = writes;
    valid_percent[r] = valid;
    port_mask[r] = mask;
    len_min[r] = lmin;
    len_max[r] = lmax;
  endtask

  task automatic schedule(int pops, int ready);
    for (int m = 0; m < Ports; m++) begin
      pop_percent[m]   = pops;
      ready_percent[m] = ready;
    end
  endtask

  task automatic release_holds();
    for (int r = 0; r < Reqs; r++) for (int m = 0; m < Ports; m++) hold[r][m] = 0;
  endtask

  task automatic drain(int limit_cycles);
    int waited = 0;
    for (int r = 0; r < Reqs; r++) gen_on[r] = 0;
    for (int r = 0; r < Reqs; r++) valid_percent[r] = 100;
    release_holds();
    paced = 0;
    schedule(100, 100);
    while (!model_empty() && waited < limit_cycles) begin
      @(posedge clk);
      waited++;
    end
    repeat (10) @(posedge clk);
    if (!model_empty()) fail("traffic did not drain");
    if (wb_valid != '0 || head_valid != '0) fail("outputs valid after draining");
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    #2 rst_n = 1'b0;
    n_resets++;
    repeat (cycles) @(posedge clk);
    // released just after a rising edge, so the next edge is the first one out of reset
    #2 rst_n = 1'b1;
  endtask

  // requester 0 fills bank 1 against its quota while the others keep moving
  task automatic quota_phase(int quota, bit others);
    longint start_accepted;
    longint start_other[Reqs];
    int expected;
    int open_beats;
    int others_held;
    int cap;
    drain(4000);
    // Cells fill in arrival order and return when their last beat has left, so
    // after draining each requester may still hold its one partly filled cell.
    open_beats  = int'(bank_beats[0][1] % longint'(CellBeats));
    others_held = 0;
    for (int r = 1; r < Reqs; r++)
      others_held += int'((bank_beats[r][1] % longint'(CellBeats)) != 0);
    cap = limit_cells(quota);
    if (!others && cap > Cells - others_held) cap = Cells - others_held;
    sw_cfg.quota[0] = 10'(quota);
    // the three limits fit the bank, so requester 0 is held by its quota alone
    sw_cfg.quota[1] = others ? 10'(OtherQuota) : 10'd0;
    sw_cfg.quota[2] = others ? 10'(OtherQuota) : 10'd0;
    start_accepted  = accepted[0];
    for (int r = 0; r < Reqs; r++) start_other[r] = req_accepted_port[r][1];
    hold[0][1] = 1;
    traffic(0, 100, 100, 'b0010, 8, 16);
    if (others) begin
      traffic(1, 60, 80, 'b1111, 1, 16);
      traffic(2, 60, 80, 'b1111, 1, 16);
    end
    schedule(60, 70);
    repeat (1500) @(posedge clk);
    expected = CellBeats * cap - open_beats + InputBeats;
    n_quota_checks++;
    if (accepted[0] - start_accepted != longint'(expected)) begin
      fail($sformatf(
           "quota %0d: requester 0 stored %0d beats, expected %0d",
           quota,
           accepted[0] - start_accepted,
           expected
           ));
    end
    if (others) begin
      for (int r = 1; r < Reqs; r++) begin
        if (req_accepted_port[r][1] - start_other[r] < 100) begin
          fail($sformatf(
               "quota %0d: requester %0d moved only %0d beats into the same bank",
               quota,
               r,
               req_accepted_port[r][1] - start_other[r]
               ));
        end
      end
    end
    gen_on[0] = 0;
    drain(6000);
    sw_cfg.quota = '0;
  endtask

  // paced pops of 16-beat writes keep a bank streaming one beat a cycle
  task automatic rate_phase(bit one_port);
    longint start[Ports];
    longint start_req[Reqs];
    int window = 2000;
    drain(4000);
    for (int r = 0; r < Reqs; r++) traffic(r, 100, 100, one_port ? 'b0001 : (1 << r), 16, 16);
    paced = 1;
    schedule(100, 100);
    repeat (500) @(posedge clk);
    for (int m = 0; m < Ports; m++) start[m] = port_beats[m];
    for (int r = 0; r < Reqs; r++) start_req[r] = accepted[r];
    repeat (window) @(posedge clk);
    n_rate_checks++;
    // round robin into the one bank gives each requester a third
    if (one_port) begin
      for (int r = 0; r < Reqs; r++) begin
        longint share = accepted[r] - start_req[r];
        if (share < longint'(window * 30 / 100) || share > longint'(window * 37 / 100)) begin
          fail($sformatf("requester %0d stored %0d of %0d beats into one bank", r, share, window));
        end
      end
    end
    for (int m = 0; m < Ports; m++) begin
      bit active = one_port ? (m == 0) : (m < Reqs);
      if (active) begin
        $display("tb_crn_xbar_queue: %s, port %0d streamed %0d beats in %0d cycles",
                 one_port ? "three requesters to one bank" : "one requester a bank", m,
                 port_beats[m] - start[m], window);
      end
      if (active && port_beats[m] - start[m] < window * 97 / 100) begin
        fail($sformatf(
             "port %0d streamed %0d beats in %0d cycles", m, port_beats[m] - start[m], window));
      end
    end
    drain(4000);
  endtask

  task automatic random_phase(int cycles, int resets);
    int chunk = cycles / (resets + 1);
    for (int i = 0; i <= resets; i++) begin
      for (int r = 0; r < Reqs; r++) begin
        traffic(r, $urandom_range(20, 90), $urandom_range(30, 100), $urandom_range(1, 15), 1,
                $urandom_range(1, 16));
        sw_cfg.quota[r] = ($urandom_range(0, 2) == 0) ? 10'd0 : 10'($urandom_range(1, 400));
      end
      for (int m = 0; m < Ports; m++) begin
        pop_percent[m]   = $urandom_range(20, 100);
        ready_percent[m] = $urandom_range(20, 100);
      end
      repeat (chunk) @(posedge clk);
      if (i < resets) apply_reset($urandom_range(1, 3));
    end
    drain(8000);
    sw_cfg.quota = '0;
  endtask

  // Requester q is fenced in mid-traffic and stops at once, possibly inside a burst's data or a
  // handshake, as its bridge does. Its queued commands still leave through the scheduler. Once
  // it is quiet it is cleared, and its data without a command is forgotten with its cells.
  int n_fences;
  int n_partial;

  task automatic fence_phase(int q);
    int waited;
    for (int r = 0; r < Reqs; r++) traffic(r, 70, 80, 'b1111, 1, 16);
    schedule(60, 70);
    repeat ($urandom_range(200, 800)) @(posedge clk);
    @(negedge clk);
    #1;
    req_fence[q] = 1'b1;
    gen_on[q] = 0;
    voq_valid[q] = 1'b0;
    wdat_valid[q] = 1'b0;
    wdat_queue[q].delete();
    voq_queue[q].delete();
    wdat_taken[q] = 0;
    voq_taken[q] = 0;
    for (int m = 0; m < Ports; m++) if (open_burst[q][m].size() != 0) n_partial++;
    waited = 0;
    forever begin
      bit queued = 0;
      @(negedge clk);
      #1;
      for (int m = 0; m < Ports; m++) if (voq_model[q][m].size() != 0) queued = 1;
      if (req_quiet[q] && queued) fail($sformatf("requester %0d quiet with commands queued", q));
      if (req_quiet[q]) break;
      if (++waited > 6000) begin
        fail($sformatf("requester %0d never quiet", q));
        break;
      end
    end
    repeat ($urandom_range(0, 5)) @(negedge clk);
    #1;
    // a push offered during the clear is not taken
    req_clear[q] = 1'b1;
    wdat_valid[q] = 1'b1;
    wdat_port[q] = MemPortBits'($urandom_range(0, Ports - 1));
    wdat[q] = random_beat();
    voq_valid[q] = 1'b1;
    voq_port[q] = wdat_port[q];
    voq_cmd[q] = '0;
    voq_cmd[q].requester = ReqBits'(q);
    repeat ($urandom_range(1, 4)) begin
      @(negedge clk);
      #1;
      if (wdat_ready[q] || voq_ready[q]) fail($sformatf("requester %0d takes a push while cleared", q));
    end
    req_clear[q] = 1'b0;
    req_fence[q] = 1'b0;
    voq_valid[q] = 1'b0;
    wdat_valid[q] = 1'b0;
    wdat_taken[q] = 0;
    voq_taken[q] = 0;
    accepted[q] = 0;
    generated[q] = 0;
    for (int m = 0; m < Ports; m++) begin
      open_burst[q][m].delete();
      done_bursts[q][m].delete();
      bank_beats[q][m] = 0;
    end
    n_fences++;
    // the cleared requester starts again at once
    traffic(q, 70, 80, 'b1111, 1, 16);
    repeat (500) @(posedge clk);
    drain(8000);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    errors = 0;
    cycle = 0;
    n_fences = 0;
    n_partial = 0;
    voq_valid = '0;
    voq_port = '0;
    voq_cmd = '0;
    wdat_valid = '0;
    wdat_port = '0;
    wdat = '0;
    pop = '0;
    wb_ready = '0;
    sw_cfg = '0;
    paced = 0;
    release_holds();
    for (int r = 0; r < Reqs; r++) begin
      gen_on[r] = 0;
      traffic(r, 50, 50, 'b1111, 1, 16);
      gen_on[r] = 0;
      for (int m = 0; m < Ports; m++) req_accepted_port[r][m] = 0;
    end
    schedule(50, 50);
    // a falling edge, so the asynchronous reset acts before the first clock edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    random_phase(12000, 2);
    rate_phase(1);
    rate_phase(0);
    // a multiple of the cell, one rounded down, one below the five-cell floor
    quota_phase(Large ? 64 : 24, 1);
    quota_phase(Large ? 30 : 22, 1);
    quota_phase(8, 1);
    quota_phase(1000, 0);
    quota_phase(0, 0);
    random_phase(12000, 2);
    // every requester fenced and cleared, then a quota check that counts on the cells that
    // requester 0 held being back
    for (int q = Reqs - 1; q >= 0; q--) fence_phase(q);
    quota_phase(Large ? 64 : 24, 1);
    fence_phase(0);
    quota_phase(8, 1);

    $display("tb_crn_xbar_queue: %0d beats in, %0d out, %0d writes and %0d reads popped",
             n_beats_in, n_beats_out, n_writes, n_reads);
    $display("tb_crn_xbar_queue: %0d quota checks, %0d rate checks, %0d resets, %0d fences (%0d with a burst's data cut short)",
             n_quota_checks, n_rate_checks, n_resets, n_fences, n_partial);
    if (n_writes == 0 || n_reads == 0 || n_resets == 0 || n_fences == 0) fail("a scenario was not reached");
    if (errors != 0) $fatal(1, "tb_crn_xbar_queue: %0d errors", errors);
    $display("TEST PASSED crn_xbar_queue seed=%0d", seed);
    $finish;
  end

  initial begin
    req_fence = '0;
    req_clear = '0;
  end

  // cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_crn_xbar_queue: watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
