// the crossbar with its queue: every burst granted once, in queue order, with its write data
module tb_crn_xbar_wrap
  import crn_pkg::*;
#(
    parameter crn_cfg_t Cfg = CrnCfgFull,
    parameter int unsigned Cycles = 20000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned Ports = Cfg.mem_ports;
  localparam int unsigned Contexts = Cfg.port_max_circuits;
  localparam int unsigned Reqs = Cfg.req_ports;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned DrainCycles = 20000;
  localparam int unsigned BacklogBits = $clog2(Cfg.seg_buf_beats) + 1;
  localparam int unsigned BacklogMax = (1 << BacklogBits) - 1;

  crn_circ_ctx_t [Ports-1:0][Contexts-1:0] ctx;
  logic [Ports-1:0] cal_valid;
  logic [Ports-1:0] cal_ctx;
  logic [Ports-1:0][Contexts-1:0] circ_ready;
  logic [Ports-1:0][Contexts-1:0][4:0] circ_len;
  logic [Ports-1:0][Contexts-1:0][BacklogBits-1:0] circ_backlog;
  logic [Ports-1:0] grant_valid;
  crn_grant_t [Ports-1:0] grant;
  logic [Ports-1:0] grant_ready;
  logic [Ports-1:0] wb_valid;
  crn_w_t [Ports-1:0] wb;
  logic [Ports-1:0] wb_ready;
  logic [Reqs-1:0] voq_valid;
  logic [Reqs-1:0][MemPortBits-1:0] voq_port;
  crn_mem_cmd_t [Reqs-1:0] voq_cmd;
  logic [Reqs-1:0] voq_ready;
  logic [Reqs-1:0] wdat_valid;
  logic [Reqs-1:0][MemPortBits-1:0] wdat_port;
  crn_w_t [Reqs-1:0] wdat;
  logic [Reqs-1:0] wdat_ready;
  crn_sw_cfg_t sw_cfg;

  crn_xbar #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctx_i         (ctx),
      .cal_valid_i   (cal_valid),
      .cal_ctx_i     (cal_ctx),
      .circ_ready_i  (circ_ready),
      .circ_len_i    (circ_len),
      .circ_backlog_i(circ_backlog),
      .grant_valid_o (grant_valid),
      .grant_o       (grant),
      .grant_ready_i (grant_ready),
      .wb_valid_o    (wb_valid),
      .wb_o          (wb),
      .wb_ready_i    (wb_ready),
      .voq_valid_i   (voq_valid),
      .voq_port_i    (voq_port),
      .voq_cmd_i     (voq_cmd),
      .voq_ready_o   (voq_ready),
      .wdat_valid_i  (wdat_valid),
      .wdat_port_i   (wdat_port),
      .wdat_i        (wdat),
      .wdat_ready_o  (wdat_ready),
      .held_i        ('0),
      .req_fence_i   ('0),
      .req_clear_i   ('0),
      .req_quiet_o   (),
      .sw_cfg_i      (sw_cfg),
      .pe_ctx_i       ('0),
      .pe_cal_valid_i ('0),
      .pe_cal_ctx_i   ('0),
      .pe_pkt_ready_i ('0),
      .pe_pkt_port_i  ('0),
      .pe_pkt_len_i   ('0),
      .pe_backlog_i   ('0),
      .pe_pkt_grant_o (),
      .pe_beat_valid_i('0),
      .pe_beat_data_i ('0),
      .pe_beat_pop_o  (),
      .pe_abort_i     ('0),
      .pe_gap_valid_i ('0),
      .pe_gap_seq_i   ('0),
      .pe_gap_ready_o (),
      .pe_msg_valid_i ('0),
      .pe_msg_i       ('0),
      .pe_msg_ready_o (),
      .pe_valid_o     (),
      .pe_data_o      (),
      .pe_side_o      (),
      .pe_credit_i    ('0),
      .pe_fence_i     ('0),
      .pe_clear_i     ('0),
      .pe_quiet_o     ()
  );

  // shared flags as the schedulers inside the crossbar see them
  logic [Ports-1:0][Contexts-1:0] shared_seen;

  for (genvar m = 0; m < Ports; m++) begin : gen_seen
    assign shared_seen[m] = dut.gen_port[m].u_sched.circ_shared_i;
  end

  typedef struct packed {
    logic write;
    logic [MemPortBits-1:0] port;
    crn_mem_cmd_t cmd;
  } burst_t;

  bit generate_on;
  longint unsigned cycle;
  burst_t plan[Reqs][$];
  int unsigned beats_sent[Reqs];
  crn_mem_cmd_t expect_cmd[Ports][Reqs][$];
  logic [DataBits-1:0] expect_data[Ports][$];
  logic [TagBits-1:0] next_tag[Reqs];
  int unsigned circ_backlog_beats[Ports][Contexts];
  int unsigned granted[Reqs];
  int unsigned granted_circuit;
  int unsigned data_checked;
  logic [Ports-1:0][Contexts-1:0] shared_expect;
  int unsigned shared_same_port;
  int unsigned shared_other_port;
  int unsigned alone_seen;

  function automatic void fail(input string what);
    errors_o++;
    $error("crossbar cycle %0d: %s", cycle, what);
    if (errors_o >= MaxErrors) $fatal(1, "crn_xbar: stopped after %0d errors", errors_o);
  endfunction

  function automatic logic [DataBits-1:0] beat_data(input int unsigned r, input crn_mem_cmd_t cmd,
                                                    input int unsigned index);
    return {cmd.addr, 8'(r), cmd.tag, 8'(index), cmd.addr ^ LocalAddrBits'(index)};
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cycle <= 0;
      voq_valid <= '0;
      wdat_valid <= '0;
      grant_ready <= '0;
      wb_ready <= '0;
      cal_valid <= '0;
      cal_ctx <= '0;
      circ_ready <= '0;
      circ_len <= '0;
      circ_backlog <= '0;
      shared_expect <= '0;
      for (int unsigned m = 0; m < Ports; m++) begin
        for (int unsigned c = 0; c < Contexts; c++) begin
          ctx[m][c] <= '0;
          circ_backlog_beats[m][c] = 0;
        end
      end
    end else begin
      cycle <= cycle + 1;

      // each scheduler sees whether another valid context had the stream of its context in the
      // cycle before
      for (int unsigned m = 0; m < Ports; m++) begin
        for (int unsigned c = 0; c < Contexts; c++) begin
          bit same_port;
          bit other_port;
          if (shared_seen[m][c] !== shared_expect[m][c]) begin
            fail($sformatf("port %0d: context %0d seen %s", m, c,
                           shared_expect[m][c] ? "alone" : "shared"));
          end
          same_port  = 1'b0;
          other_port = 1'b0;
          for (int unsigned n = 0; n < Ports; n++) begin
            for (int unsigned d = 0; d < Contexts; d++) begin
              if (ctx[n][d].valid && (ctx[n][d].stream == ctx[m][c].stream)) begin
                if ((n == m) && (d != c)) same_port = 1'b1;
                if (n != m) other_port = 1'b1;
              end
            end
          end
          shared_expect[m][c] <= same_port || other_port;
          if (ctx[m][c].valid) begin
            if (same_port) shared_same_port++;
            if (other_port) shared_other_port++;
            if (!same_port && !other_port) alone_seen++;
          end
        end
      end

      // grants: circuits with credit, requester heads in queue order, write data in grant order
      for (int unsigned m = 0; m < Ports; m++) begin
        if (grant_valid[m] && grant_ready[m]) begin
          if (grant[m].circuit) begin
            int unsigned c;
            c = grant[m].ctx;
            if (!ctx[m][c].valid || !circ_ready[m][c])
              fail($sformatf("port %0d: idle circuit granted", m));
            circ_backlog_beats[m][c] -= circ_len[m][c];
            granted_circuit++;
          end else begin
            int unsigned r;
            r = grant[m].cmd.requester;
            if ((r >= Reqs) || (expect_cmd[m][r].size() == 0)) begin
              fail($sformatf("port %0d: grant of a burst never queued", m));
            end else if (grant[m].cmd != expect_cmd[m][r][0]) begin
              fail($sformatf("port %0d: requester %0d granted out of queue order", m, r));
            end else begin
              crn_mem_cmd_t cmd;
              cmd = expect_cmd[m][r].pop_front();
              granted[r]++;
              if (cmd.write) begin
                for (int unsigned i = 0; i <= cmd.len; i++) begin
                  expect_data[m].push_back(beat_data(r, cmd, i));
                end
              end
            end
          end
        end
        if (wb_valid[m] && wb_ready[m]) begin
          if (expect_data[m].size() == 0) begin
            fail($sformatf("port %0d: write data before its grant", m));
          end else if (wb[m].data != expect_data[m].pop_front()) begin
            fail($sformatf("port %0d: write data out of grant order", m));
          end else begin
            data_checked++;
          end
        end
        grant_ready[m] <= $urandom_range(0, 9) != 0;
        wb_ready[m] <= $urandom_range(0, 4) != 0;

        // one circuit per port, with a calendar slot every fourth cycle, and a second context
        // without bursts, the streams of both drawn anew every 500 cycles
        ctx[m][0].valid <= 1'b1;
        ctx[m][0].slots <= 5'd16;
        ctx[m][1].slots <= 5'd4;
        if (cycle % 500 == 0) begin
          ctx[m][0].stream <= StreamBits'($urandom());
          ctx[m][1].stream <= StreamBits'($urandom());
          ctx[m][1].valid  <= 1'($urandom_range(0, 1));
        end
        cal_valid[m] <= (cycle % 4 == 0);
        cal_ctx[m] <= 1'b0;
        if (generate_on && ($urandom_range(0, 9) == 0)) circ_backlog_beats[m][0]++;
        if (!(grant_valid[m] && !grant_ready[m] && grant[m].circuit)) begin
          int unsigned len;
          len = (circ_backlog_beats[m][0] > 16) ? 16 : circ_backlog_beats[m][0];
          circ_ready[m][0] <= (len != 0);
          circ_len[m][0]   <= 5'(len);
        end
        circ_backlog[m][0] <= BacklogBits'((circ_backlog_beats[m][0] > BacklogMax) ? BacklogMax :
                                           circ_backlog_beats[m][0]);
      end

      // requesters: the beats of a write, then its command, each held until taken
      for (int unsigned r = 0; r < Reqs; r++) begin
        bit held;
        held = (wdat_valid[r] && !wdat_ready[r]) || (voq_valid[r] && !voq_ready[r]);
        if (wdat_valid[r] && wdat_ready[r]) beats_sent[r]++;
        if (voq_valid[r] && voq_ready[r]) begin
          burst_t done_burst;
          done_burst = plan[r].pop_front();
          expect_cmd[done_burst.port][r].push_back(done_burst.cmd);
          beats_sent[r] = 0;
        end
        if (generate_on && (plan[r].size() == 0) && ($urandom_range(0, 3) == 0)) begin
          burst_t burst;
          burst.write = 1'($urandom_range(0, 1));
          burst.port = MemPortBits'($urandom_range(0, Ports - 1));
          burst.cmd.write = burst.write;
          burst.cmd.requester = ReqBits'(r);
          burst.cmd.tag = next_tag[r];
          next_tag[r] = next_tag[r] + 1'b1;
          burst.cmd.addr = LocalAddrBits'({$urandom(), $urandom()}) & ~LocalAddrBits'(6'h3f);
          burst.cmd.len = BurstLenBits'($urandom_range(0, 15));
          plan[r].push_back(burst);
        end
        if (!held) begin
          wdat_valid[r] <= 1'b0;
          voq_valid[r]  <= 1'b0;
          if (plan[r].size() != 0) begin
            burst_t burst;
            burst = plan[r][0];
            if (burst.write && (beats_sent[r] <= burst.cmd.len)) begin
              wdat_valid[r] <= 1'b1;
              wdat_port[r]  <= burst.port;
              wdat[r].data  <= beat_data(r, burst.cmd, beats_sent[r]);
              wdat[r].strb  <= '1;
              wdat[r].last  <= (beats_sent[r] == burst.cmd.len);
            end else begin
              voq_valid[r] <= 1'b1;
              voq_port[r]  <= burst.port;
              voq_cmd[r]   <= burst.cmd;
            end
          end
        end
      end
    end
  end

  initial begin
    bit drained;
    errors_o = 0;
    done_o = 1'b0;
    granted_circuit = 0;
    data_checked = 0;
    shared_same_port = 0;
    shared_other_port = 0;
    alone_seen = 0;
    for (int unsigned r = 0; r < Reqs; r++) begin
      next_tag[r] = '0;
      beats_sent[r] = 0;
      granted[r] = 0;
    end
    sw_cfg = '0;
    sw_cfg.weight[0] = 8'd4;
    sw_cfg.weight[1] = 8'd2;
    sw_cfg.weight[2] = 8'd1;
    sw_cfg.quota[0] = 10'd512;
    sw_cfg.quota[1] = 10'd256;
    sw_cfg.quota[2] = 10'd256;
    generate_on = 1'b1;
    @(posedge rst_ni);
    repeat (Cycles) @(posedge clk_i);
    generate_on = 1'b0;
    drained = 1'b0;
    for (int unsigned i = 0; i < DrainCycles && !drained; i++) begin
      @(posedge clk_i);
      drained = 1'b1;
      for (int unsigned r = 0; r < Reqs; r++) begin
        if (plan[r].size() != 0) drained = 1'b0;
        for (int unsigned m = 0; m < Ports; m++) if (expect_cmd[m][r].size() != 0) drained = 1'b0;
      end
      for (int unsigned m = 0; m < Ports; m++) if (expect_data[m].size() != 0) drained = 1'b0;
    end
    if (!drained) fail("bursts or write data left after the drain");
    if (granted_circuit == 0 || data_checked == 0) fail("no circuit grant or no write data seen");
    if ((shared_same_port == 0) || (shared_other_port == 0) || (alone_seen == 0)) begin
      fail("no stream shared on one port, shared across ports, or alone was seen");
    end
    for (int unsigned r = 0; r < Reqs; r++)
    if (granted[r] == 0) fail("a requester was never granted");
    $display("crossbar: %0d %0d %0d requester bursts, %0d circuit bursts, %0d write beats checked",
             granted[0], granted[1], granted[2], granted_circuit, data_checked);
    $display("crossbar: context cycles shared on the port %0d, across ports %0d, alone %0d",
             shared_same_port, shared_other_port, alone_seen);
    done_o = 1'b1;
  end

endmodule

module tb_crn_xbar_sched;
  import crn_pkg::*;

`ifdef CRN_CFG_REDUCED
  localparam crn_cfg_t Cfg = CrnCfgReduced;
`else
  localparam crn_cfg_t Cfg = CrnCfgFull;
`endif
  localparam int unsigned Ports = Cfg.mem_ports;
  localparam int unsigned Contexts = Cfg.port_max_circuits;
  localparam int unsigned Reqs = Cfg.req_ports;
  localparam int unsigned LenBits = 5;
  localparam int unsigned CalSlots = Cfg.cal_slots;
  localparam int unsigned BucketMax = Cfg.bucket_beats;
  // a circuit may run this many beats of credit below zero
  localparam int CreditMargin = 4;
  localparam int unsigned Window = 10000;
  localparam real ShareTolerance = 0.05;
  localparam real StopTolerance = 0.02;
  localparam real RoundTolerance = 0.1;
  localparam int unsigned QuantumDelay = 3;
  localparam int unsigned DebtCycles = 450000;
  localparam int unsigned Warmup = 3000;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned RefreshPeriod = 3600;
  localparam int unsigned RefreshCycles = 100;
  localparam int unsigned BacklogLimit = 256;
  // beats of the segment buffer left after a stall of 1.3 us and of 1 us
  localparam int unsigned MarginLong = 12;
  localparam int unsigned MarginShort = 68;
  localparam int unsigned StallTurnPeriod = 9000;
  localparam int unsigned HeadWaitLimit = 20000;
  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned AgeRounds = 16;
  localparam int unsigned PopHold = 4;
  localparam int unsigned StallCycles = 16;
  localparam int unsigned RecentCycles = 1023;
  localparam int DebtBound = Ports * (MaxBurstBeats + 1);
  localparam int unsigned BacklogBits = $clog2(Cfg.seg_buf_beats) + 1;
  localparam int unsigned BacklogMax = (1 << BacklogBits) - 1;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int errors;
  int unsigned seed;

  // design under test: four schedulers and the ledger, wired as in the crossbar
  crn_circ_ctx_t [Ports-1:0][Contexts-1:0] ctx;
  logic [Ports-1:0] cal_valid;
  logic [Ports-1:0] cal_ctx;
  logic [Ports-1:0][Contexts-1:0] circ_ready;
  logic [Ports-1:0][Contexts-1:0][LenBits-1:0] circ_len;
  logic [Ports-1:0][Contexts-1:0][BacklogBits-1:0] circ_backlog;
  logic [Ports-1:0][Reqs-1:0] head_valid;
  crn_mem_cmd_t [Ports-1:0][Reqs-1:0] head_cmd;
  logic [Ports-1:0][Reqs-1:0] pop;
  logic [Ports-1:0] grant_valid;
  crn_grant_t [Ports-1:0] grant;
  logic [Ports-1:0] grant_ready;
  logic [Ports-1:0][Reqs-1:0] credit;
  logic [Reqs-1:0] positive;
  logic round;
  logic [Reqs-1:0] age;
  logic [Reqs-1:0][Reqs-1:0] ahead;
  logic [Ports-1:0] charge_valid;
  logic [Ports-1:0] charge_credit;
  logic [Ports-1:0][ReqBits-1:0] charge_req;
  logic [Ports-1:0][LenBits-1:0] charge_len;
  logic [Ports-1:0][Reqs-1:0] backlog;
  logic [Ports-1:0] stalled;
  logic [Ports-1:0] free;
  logic [Reqs-1:0] tag_wait;
  logic [Ports-1:0][Contexts-1:0] circ_shared;

  // a context shares its stream's read port with every other context of the stream, a cycle after
  // the table shows them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      circ_shared <= '0;
    end else begin
      for (int unsigned m = 0; m < Ports; m++) begin
        for (int unsigned c = 0; c < Contexts; c++) begin
          bit shared;
          shared = 1'b0;
          for (int unsigned n = 0; n < Ports; n++) begin
            for (int unsigned d = 0; d < Contexts; d++) begin
              if (((n != m) || (d != c)) && ctx[n][d].valid && (ctx[n][d].stream == ctx[m][c].stream))
                shared = 1'b1;
            end
          end
          circ_shared[m][c] <= shared;
        end
      end
    end
  end
  crn_sw_cfg_t sw_cfg;

  for (genvar m = 0; m < Ports; m++) begin : gen_dut
    crn_xbar_sched #(
        .Cfg(Cfg)
    ) u_sched (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .ctx_i          (ctx[m]),
        .cal_valid_i    (cal_valid[m]),
        .cal_ctx_i      (cal_ctx[m]),
        .circ_ready_i   (circ_ready[m]),
        .circ_len_i     (circ_len[m]),
        .circ_backlog_i (circ_backlog[m]),
        .circ_shared_i  (circ_shared[m]),
        .head_valid_i   (head_valid[m]),
        .head_cmd_i     (head_cmd[m]),
        .pop_o          (pop[m]),
        .held_i         (tag_wait),
        .grant_valid_o  (grant_valid[m]),
        .grant_o        (grant[m]),
        .grant_ready_i  (grant_ready[m]),
        .credit_i       (credit),
        .positive_i     (positive),
        .round_i        (round),
        .age_i          (age),
        .ahead_i        (ahead),
        .charge_valid_o (charge_valid[m]),
        .charge_credit_o(charge_credit[m]),
        .charge_req_o   (charge_req[m]),
        .charge_len_o   (charge_len[m]),
        .backlog_o      (backlog[m]),
        .stalled_o      (stalled[m]),
        .free_o         (free[m])
    );
  end

  logic wrap_rst_n;
  logic wrap_done;
  int   wrap_errors;

  tb_crn_xbar_wrap #(
      .Cfg(Cfg)
  ) u_wrap (
      .clk_i   (clk),
      .rst_ni  (wrap_rst_n),
      .done_o  (wrap_done),
      .errors_o(wrap_errors)
  );

  crn_xbar_ledger #(
      .Cfg(Cfg)
  ) u_ledger (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .sw_cfg_i       (sw_cfg),
      .charge_valid_i (charge_valid),
      .charge_credit_i(charge_credit),
      .charge_req_i   (charge_req),
      .charge_len_i   (charge_len),
      .backlog_i      (backlog),
      .stalled_i      (stalled),
      .free_i         (free),
      .clear_i        ('0),
      .credit_o       (credit),
      .positive_o     (positive),
      .round_o        (round),
      .age_o          (age),
      .ahead_o        (ahead)
  );

  // scenario settings
  int unsigned weight[Reqs];
  int unsigned quantum_setting;
  bit active[Ports][Reqs];
  int unsigned load_percent[Ports][Reqs];
  bit ctx_on[Ports][Contexts];
  int unsigned ctx_slots[Ports][Contexts];
  int unsigned rate_num[Ports][Contexts];
  int unsigned rate_den[Ports][Contexts];
  int unsigned ctx_stream[Ports][Contexts];
  bit ctx_sparse[Ports][Contexts];
  bit eager;
  bit settle;
  bit random_len;
  bit refresh;
  int unsigned random_stall_permille;
  int unsigned sparse_permille;
  int unsigned head_gap;
  bit closed;
  int unsigned tags_held[Reqs];

  // models
  bit cal_member[Ports][Contexts];
  bit cal_own[Ports][CalSlots];
  bit cal_second[Ports][CalSlots];
  int unsigned cal_ptr[Ports];
  int bucket[Ports][Contexts];
  int unsigned wait_left[Ports];
  bit offer_out[Ports];
  crn_grant_t last_grant[Ports];
  bit tie_pref[Ports];
  int unsigned backlog_beats[Ports][Contexts];
  int unsigned arrive_acc[Ports][Contexts];
  int unsigned burst_pos[Ports][Contexts];
  int unsigned circ_age[Ports][Contexts];
  int unsigned bridge_settle[Ports][Contexts];
  int unsigned sched_settle[Ports][Contexts];
  int unsigned last_backlog[Ports][Contexts];
  bit settle_last[Ports][Contexts];
  bit settle_shown[Ports][Contexts];
  crn_mem_cmd_t voq[Ports][Reqs][$];
  int unsigned gap_left[Ports][Reqs];
  longint unsigned head_since[Ports][Reqs];
  int unsigned stall_left[Ports];
  int unsigned refresh_phase[Ports];
  logic [TagBits-1:0] next_tag[Reqs];
  longint unsigned tag_release[Reqs][$];
  int unsigned tags_free[Reqs];
  int unsigned next_port[Reqs];

  // measurements
  longint unsigned req_beats[Ports][Reqs];
  longint unsigned circ_beats[Ports][Contexts];
  longint unsigned max_head_wait[Reqs];
  int unsigned head_rounds[Ports][Reqs];
  int unsigned age_part[Reqs];
  bit age_step[Reqs];
  int unsigned aged_grants;
  int unsigned max_backlog;
  int unsigned rounds;
  int unsigned decisions_both;
  int unsigned circuit_waits;
  int unsigned settle_req_grants;
  int unsigned shared_passes;
  int unsigned single_waits;
  int unsigned stall_cycles;

  // reference of the shared ledger
  longint credit_model[Reqs];
  longint credit_next[Reqs];
  longint topped_before[Reqs];
  longint refilled[Reqs];
  bit round_model;
  bit charge_due[Ports];
  int unsigned charge_due_req[Ports];
  int unsigned charge_due_len[Ports];
  bit backlogged_model[Ports][Reqs];
  int unsigned pop_hold[Ports][Reqs];
  bit backlog_seen[Ports][Reqs];
  longint unsigned backlog_last[Ports][Reqs];
  int unsigned ready_low[Ports];
  bit served_any[Ports];
  int unsigned served_last[Ports];
  int unsigned unpaid_grants;

  function automatic void fail(input string what);
    errors++;
    $error("tb_crn_xbar_sched cycle %0d: %s", cycle, what);
    if (errors >= MaxErrors) $fatal(1, "tb_crn_xbar_sched: stopped after %0d errors", errors);
  endfunction

  // even spread: the first context over all slots, the second over the free ones
  function automatic void build_calendar(input int unsigned m);
    int unsigned first;
    int unsigned second;
    int unsigned free_slots;
    int unsigned k;
    first = cal_member[m][0] ? ctx_slots[m][0] : 0;
    second = cal_member[m][1] ? ctx_slots[m][1] : 0;
    free_slots = CalSlots - first;
    k = 0;
    for (int unsigned i = 0; i < CalSlots; i++) begin
      bit own_first;
      own_first = ((i + 1) * first / CalSlots) != (i * first / CalSlots);
      cal_own[m][i] = own_first;
      cal_second[m][i] = 1'b0;
      if (!own_first) begin
        if (((k + 1) * second / free_slots) != (k * second / free_slots)) begin
          cal_own[m][i] = 1'b1;
          cal_second[m][i] = 1'b1;
        end
        k++;
      end
    end
  endfunction

  function automatic crn_mem_cmd_t new_cmd(input int unsigned r);
    crn_mem_cmd_t cmd;
    cmd.write = 1'($urandom_range(0, 1));
    cmd.requester = ReqBits'(r);
    cmd.tag = next_tag[r];
    next_tag[r] = next_tag[r] + 1'b1;
    cmd.addr = {$urandom(), $urandom()};
    if (random_len && ($urandom_range(0, 3) == 0)) begin
      cmd.len = BurstLenBits'($urandom_range(0, 15));
    end else begin
      cmd.len = 4'hf;
    end
    return cmd;
  endfunction

  function automatic int unsigned weight_of(input int unsigned r);
    return (weight[r] == 0) ? 1 : weight[r];
  endfunction

  // beats per round of requester r, from the WEIGHTS and QUANTUM rules
  function automatic int unsigned quantum_of(input int unsigned r);
    return weight_of(r) * ((quantum_setting == 0) ? 16 : quantum_setting);
  endfunction

  function automatic bit circuit_eligible(input int unsigned m, input int unsigned c);
    return ctx[m][c].valid && circ_ready[m][c] && (circ_len[m][c] != 0) &&
        (bucket[m][c] + CreditMargin >= int'(circ_len[m][c]));
  endfunction

  function automatic void reset_models();
    for (int unsigned m = 0; m < Ports; m++) begin
      cal_ptr[m] = 0;
      wait_left[m] = 0;
      offer_out[m] = 1'b0;
      tie_pref[m] = 1'b0;
      stall_left[m] = 0;
      for (int unsigned c = 0; c < Contexts; c++) begin
        bucket[m][c] = 0;
        backlog_beats[m][c] = 0;
        arrive_acc[m][c] = $urandom_range(0, 11);
        burst_pos[m][c] = $urandom_range(0, 63);
        circ_age[m][c] = 0;
        bridge_settle[m][c] = 0;
        sched_settle[m][c] = 0;
        settle_last[m][c] = 1'b0;
        settle_shown[m][c] = 1'b1;
        last_backlog[m][c] = 0;
      end
      for (int unsigned r = 0; r < Reqs; r++) begin
        head_rounds[m][r] = 0;
        age_part[r] = 0;
        voq[m][r].delete();
        gap_left[m][r]   = 0;
        head_since[m][r] = cycle;
      end
    end
  endfunction

  // checks on the values of this cycle, then the models step to the next one
  bit traffic_seeded = 1'b0;
  always @(posedge clk) begin
    if (!traffic_seeded) begin
      process::self().srandom(seed + 7919);
      traffic_seeded = 1'b1;
    end
    cycle <= cycle + 1;
    if (!rst_n) begin
      reset_models();
      reset_ledger_model();
      for (int unsigned m = 0; m < Ports; m++) begin
        cal_valid[m] <= 1'b0;
        cal_ctx[m] <= 1'b0;
        grant_ready[m] <= 1'b1;
        for (int unsigned c = 0; c < Contexts; c++) begin
          ctx[m][c] <= '0;
          circ_ready[m][c] <= 1'b0;
          circ_len[m][c] <= '0;
          circ_backlog[m][c] <= '0;
        end
        for (int unsigned r = 0; r < Reqs; r++) begin
          head_valid[m][r] <= 1'b0;
          head_cmd[m][r]   <= '0;
        end
      end
      tag_wait <= '0;
    end else begin
      if (round) rounds++;
      step_ages();
      check_ledger();
      for (int unsigned m = 0; m < Ports; m++) begin
        check_unpaid(m);
        check_port(m);
      end
      step_ledger();
      step_tags();
      for (int unsigned m = 0; m < Ports; m++) begin
        step_port(m);
      end
    end
  end

  // The ledger takes a change of the weights or of QUANTUM three cycles later, and uses 16 beats
  // in the first three cycles after reset.
  crn_sw_cfg_t cfg_seen[QuantumDelay];
  int unsigned cfg_cycles;

  function automatic int unsigned ledger_quantum(input int unsigned r);
    crn_sw_cfg_t seen;
    if (cfg_cycles < QuantumDelay) return 16;
    seen = cfg_seen[QuantumDelay-1];
    return ((seen.weight[r] == 0) ? 1 : seen.weight[r]) * ((seen.quantum == 0) ? 16 : seen.quantum);
  endfunction

  always @(posedge clk) begin
    cfg_seen[0] <= sw_cfg;
    for (int unsigned i = 1; i < QuantumDelay; i++) cfg_seen[i] <= cfg_seen[i-1];
    if (!rst_n) begin
      cfg_cycles <= 0;
    end else begin
      for (int unsigned r = 0; r < Reqs; r++) begin
        if (longint'(u_ledger.quantum_q[r]) != longint'(ledger_quantum(r))) begin
          fail($sformatf(
               "ledger quantum of requester %0d is %0d, %0d expected",
               r,
               longint'(u_ledger.quantum_q[r]),
               ledger_quantum(
                   r
               )
               ));
        end
      end
      if (cfg_cycles < QuantumDelay) cfg_cycles <= cfg_cycles + 1;
    end
  end

  // a head ages one step a round, or once its requester's quanta since the last step reach 16
  function automatic void step_ages();
    for (int unsigned r = 0; r < Reqs; r++) begin
      age_step[r] = 1'b0;
      if (round) begin
        if (ledger_quantum(r) > 16) begin
          age_step[r] = 1'b1;
        end else begin
          age_part[r] += ledger_quantum(r);
          if (age_part[r] >= 16) begin
            age_part[r] -= 16;
            age_step[r] = 1'b1;
          end
        end
      end
    end
  endfunction

  // A context granted in the last three cycles with a full burst of backlog and more than the
  // other context in the cycle before, and credit for a full burst, keeps the other context from
  // being offered, and the requesters too if it showed its burst in the first cycle after its
  // last such wait.
  function automatic bit circuit_settling_alone(input int unsigned m, input int unsigned c);
    return (sched_settle[m][c] != 0) && (last_backlog[m][c] >= 16) &&
        (last_backlog[m][c] > last_backlog[m][1-c]) && (bucket[m][c] + CreditMargin >= 16);
  endfunction

  function automatic bit circuit_settling(input int unsigned m, input int unsigned c);
    return circuit_settling_alone(m, c) && !circ_shared[m][c];
  endfunction

  // Reference ledger, from the rules of requester arbitration. It follows the bursts the ports
  // offer and the queue heads and stalls the testbench drives, and keeps its own credits.
  function automatic void reset_ledger_model();
    for (int unsigned r = 0; r < Reqs; r++) begin
      credit_model[r]  = 0;
      topped_before[r] = 0;
    end
    for (int unsigned m = 0; m < Ports; m++) begin
      charge_due[m] = 1'b0;
      ready_low[m]  = 0;
      served_any[m] = 1'b0;
      for (int unsigned r = 0; r < Reqs; r++) begin
        pop_hold[m][r] = 0;
        backlog_seen[m][r] = 1'b0;
      end
    end
  endfunction

  // round end and credits of this cycle, then the charges that land in it
  function automatic void check_ledger();
    bit contended_any;
    bit blocked;
    for (int unsigned r = 0; r < Reqs; r++) begin
      if (longint'(u_ledger.credit_q[r]) != credit_model[r]) begin
        fail($sformatf("ledger credit of requester %0d is %0d, %0d expected", r,
                       longint'(u_ledger.credit_q[r]), credit_model[r]));
      end
    end

    contended_any = 1'b0;
    blocked = 1'b0;
    for (int unsigned m = 0; m < Ports; m++) begin
      int unsigned waiting;
      waiting = 0;
      for (int unsigned r = 0; r < Reqs; r++) begin
        backlogged_model[m][r] = head_valid[m][r] || (pop_hold[m][r] != 0);
        if (backlogged_model[m][r]) waiting++;
      end
      if ((waiting >= 2) && (ready_low[m] < StallCycles)) begin
        contended_any = 1'b1;
        for (int unsigned r = 0; r < Reqs; r++) begin
          if (backlogged_model[m][r] && (credit_model[r] > 0)) blocked = 1'b1;
        end
      end
    end
    round_model = contended_any && !blocked;
    if (round != round_model) begin
      fail($sformatf("ledger round end is %0d, %0d expected", round, round_model));
    end

    for (int unsigned r = 0; r < Reqs; r++) begin
      longint quantum;
      longint floor;
      longint next;
      quantum = longint'(ledger_quantum(r));
      floor = (quantum > DebtBound) ? -quantum : -longint'(DebtBound);
      refilled[r] = credit_model[r];
      if (round_model) begin
        refilled[r] = (credit_model[r] > 0) ? quantum : credit_model[r] + quantum;
      end
      next = refilled[r];
      for (int unsigned m = 0; m < Ports; m++) begin
        if (charge_due[m] && (charge_due_req[m] == r)) next -= longint'(charge_due_len[m]);
      end
      if (next < floor) next = floor;
      if (next > quantum) next = quantum;
      credit_next[r] = next;
    end
  endfunction

  // A requester burst offered while no head is aged or has positive credit goes to a head whose
  // credit plus quantum of the cycle before no other head exceeds, the first such head after the
  // requester served last, which moves on by one at a round end without a requester burst. Before
  // the first burst after reset only the first part is checked.
  function automatic void check_unpaid(input int unsigned m);
    bit deciding;
    bit leading[Reqs];
    int unsigned r;
    int expected;
    deciding = grant_valid[m] && !offer_out[m] && !grant[m].circuit;
    charge_due[m] = 1'b0;
    if (!deciding) begin
      if (round_model) served_last[m] = (served_last[m] + 1) % Reqs;
      return;
    end
    r = grant[m].cmd.requester;

    // charge of this offer, seen by the ledger in the next cycle
    for (int unsigned q = 0; q < Reqs; q++) begin
      bit recent;
      recent = backlog_seen[m][q] && (cycle - backlog_last[m][q] <= RecentCycles);
      if ((q != r) && (backlogged_model[m][q] || (tag_wait[q] && recent))) charge_due[m] = 1'b1;
    end
    charge_due_req[m] = r;
    charge_due_len[m] = grant[m].cmd.len + 1;

    for (int unsigned q = 0; q < Reqs; q++) begin
      if (head_valid[m][q] && ((head_rounds[m][q] >= AgeRounds) || (refilled[q] > 0))) begin
        served_any[m]  = 1'b1;
        served_last[m] = r;
        return;
      end
    end

    for (int unsigned q = 0; q < Reqs; q++) begin
      leading[q] = head_valid[m][q];
      for (int unsigned other = 0; other < Reqs; other++) begin
        if (head_valid[m][other] && (topped_before[other] > topped_before[q])) leading[q] = 1'b0;
      end
    end
    expected = -1;
    for (int unsigned step = 1; step <= Reqs; step++) begin
      int unsigned q;
      q = (served_last[m] + step) % Reqs;
      if ((expected < 0) && leading[q]) expected = q;
    end

    unpaid_grants++;
    if ((r >= Reqs) || !leading[r]) begin
      fail($sformatf(
           "port %0d: requester %0d granted without credit behind another head's credit plus quantum",
           m, r));
    end else if (served_any[m] && (r != expected)) begin
      fail($sformatf(
           "port %0d: requester %0d granted without credit, requester %0d expected after requester %0d",
           m, r, expected, served_last[m]));
    end
    served_any[m]  = 1'b1;
    served_last[m] = r;
  endfunction

  // credits, pop holds, stalls and recent backlog step to the next cycle
  function automatic void step_ledger();
    for (int unsigned r = 0; r < Reqs; r++) begin
      topped_before[r] = credit_model[r] + longint'(ledger_quantum(r));
      credit_model[r]  = credit_next[r];
    end
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned r = 0; r < Reqs; r++) begin
        if (backlogged_model[m][r]) begin
          backlog_seen[m][r] = 1'b1;
          backlog_last[m][r] = cycle;
        end
        if (grant_valid[m] && grant_ready[m] && !grant[m].circuit &&
            (grant[m].cmd.requester == ReqBits'(r))) begin
          pop_hold[m][r] = PopHold;
        end else if (pop_hold[m][r] != 0) begin
          pop_hold[m][r]--;
        end
      end
      if (grant_ready[m]) ready_low[m] = 0;
      else if (ready_low[m] < StallCycles) ready_low[m]++;
    end
  endfunction

  task automatic check_port(input int unsigned m);
    bit handshake;
    bit deciding;
    bit eligible[Contexts];
    bit settling[Contexts];
    bit offerable[Contexts];
    bit hold_req;
    bit any_head;
    bit spared;
    int unsigned len;

    handshake = grant_valid[m] && grant_ready[m];
    deciding  = grant_valid[m] && !offer_out[m];
    any_head  = 1'b0;
    for (int unsigned r = 0; r < Reqs; r++) any_head |= head_valid[m][r];
    for (int unsigned c = 0; c < Contexts; c++) begin
      eligible[c] = circuit_eligible(m, c);
      settling[c] = circuit_settling(m, c);
    end
    hold_req = 1'b0;
    spared = 1'b0;
    for (int unsigned c = 0; c < Contexts; c++) begin
      offerable[c] = eligible[c] && !settling[1-c];
      hold_req |= settling[c] && settle_shown[m][c];
      spared |= circ_shared[m][c] && circuit_settling_alone(m, c);
    end

    // an offer is held until taken
    if (offer_out[m] && (!grant_valid[m] || (grant[m] != last_grant[m]))) begin
      fail($sformatf("port %0d: grant changed while not taken", m));
    end

    // one burst at a time, and never idle with work to do
    if (deciding && (wait_left[m] != 0)) begin
      fail($sformatf("port %0d: grant %0d cycles early", m, wait_left[m]));
    end
    if (!offer_out[m] && (wait_left[m] == 0) && !grant_valid[m] &&
        (offerable[0] || offerable[1] || (any_head && !hold_req))) begin
      if (spared && !settling[0] && !settling[1]) begin
        fail($sformatf("port %0d: idle with work while only a shared context would wait", m));
      end else begin
        fail($sformatf("port %0d: idle with an eligible circuit or a queued burst", m));
      end
    end

    // a context whose stream has another context lets the other context and the requesters go,
    // and a context of a single-ring stream beside it still waits
    for (int unsigned c = 0; c < Contexts; c++) begin
      if (deciding && circ_shared[m][c] && circuit_settling_alone(m, c) && !settling[1-c] &&
          !(grant[m].circuit && (grant[m].ctx == 1'(c)))) begin
        shared_passes++;
      end
      if (!offer_out[m] && (wait_left[m] == 0) && settling[c] && !eligible[c] &&
          circ_shared[m][1-c] && (eligible[1-c] || (any_head && settle_shown[m][c]))) begin
        single_waits++;
      end
    end

    // the larger backlog keeps its turn while the bridge forms its next burst, from the requesters
    // only where the context showed its burst after its last wait
    for (int unsigned c = 0; c < Contexts; c++) begin
      if (!offer_out[m] && (wait_left[m] == 0) && settling[c] && !eligible[c]) begin
        if (eligible[1-c] || (any_head && settle_shown[m][c])) circuit_waits++;
        if (deciding && !grant[m].circuit) settle_req_grants++;
      end
    end
    if (deciding && grant[m].circuit && settling[1-grant[m].ctx]) begin
      fail($sformatf(
           "port %0d: context %0d offered while context %0d settled, backlogs %0d/%0d",
           m,
           grant[m].ctx,
           1 - grant[m].ctx,
           last_backlog[m][0],
           last_backlog[m][1]
           ));
    end
    if (deciding && !grant[m].circuit && hold_req) begin
      fail($sformatf(
           "port %0d: a requester offered while a context settled, backlogs %0d/%0d",
           m,
           last_backlog[m][0],
           last_backlog[m][1]
           ));
    end

    // a head that waited the fixed number of rounds goes first among the requesters
    if (deciding && !grant[m].circuit) begin
      bit any_aged;
      int unsigned r;
      any_aged = 1'b0;
      for (int unsigned q = 0; q < Reqs; q++) begin
        any_aged |= head_valid[m][q] && (head_rounds[m][q] >= AgeRounds);
      end
      r = grant[m].cmd.requester;
      if (any_aged) begin
        aged_grants++;
        if ((r >= Reqs) || (head_rounds[m][r] < AgeRounds)) begin
          fail($sformatf(
               "port %0d: requester %0d granted over a head aged %0d rounds", m, r, AgeRounds));
        end
      end
    end
    for (int unsigned q = 0; q < Reqs; q++) begin
      if (!head_valid[m][q] || pop[m][q]) head_rounds[m][q] = 0;
      else if (age_step[q]) head_rounds[m][q]++;
    end

    // circuit priority, larger backlog first, ties alternate
    if (deciding) begin
      if (grant[m].circuit) begin
        int unsigned c;
        c = grant[m].ctx;
        if (!eligible[c]) begin
          fail($sformatf("port %0d: context %0d granted without credit or burst", m, c));
        end else if (offerable[1-c]) begin
          int unsigned expect_ctx;
          decisions_both++;
          if (circ_backlog[m][0] > circ_backlog[m][1]) expect_ctx = 0;
          else if (circ_backlog[m][1] > circ_backlog[m][0]) expect_ctx = 1;
          else begin
            expect_ctx  = tie_pref[m];
            tie_pref[m] = !tie_pref[m];
          end
          if (c != expect_ctx) begin
            fail($sformatf("port %0d: context %0d granted ahead of context %0d", m, c, expect_ctx));
          end
        end
      end else if (offerable[0] || offerable[1]) begin
        fail($sformatf("port %0d: requester granted while a circuit was eligible", m));
      end
    end

    if (!handshake) begin
      if (pop[m] != '0) fail($sformatf("port %0d: pop without a grant", m));
    end else if (grant[m].circuit) begin
      int unsigned c;
      c   = grant[m].ctx;
      len = circ_len[m][c];
      if (pop[m] != '0) fail($sformatf("port %0d: pop with a circuit grant", m));
      if (bucket[m][c] + CreditMargin < int'(len))
        fail($sformatf("port %0d: bucket %0d short of %0d", m, c, len));
      circ_beats[m][c] += len;
    end else begin
      int unsigned r;
      len = grant[m].cmd.len + 1;
      r   = grant[m].cmd.requester;
      if ((r >= Reqs) || (pop[m] != (1 << r))) begin
        fail($sformatf("port %0d: pop %b does not match requester %0d", m, pop[m], r));
      end else if (!head_valid[m][r] || (voq[m][r].size() == 0) ||
                   (grant[m].cmd != voq[m][r][0])) begin
        fail($sformatf("port %0d: granted command is not the head of requester %0d", m, r));
      end else begin
        longint unsigned waited;
        void'(voq[m][r].pop_front());
        if (closed) tag_release[r].push_back(cycle + len + $urandom_range(40, 120));
        waited = cycle - head_since[m][r];
        if (waited > max_head_wait[r]) max_head_wait[r] = waited;
        req_beats[m][r] += len;
      end
    end

    // bucket reference
    for (int unsigned c = 0; c < Contexts; c++) begin
      if (!ctx[m][c].valid) begin
        bucket[m][c] = 0;
      end else begin
        if (cal_valid[m] && (cal_ctx[m] == 1'(c)) && (bucket[m][c] < int'(BucketMax))) begin
          bucket[m][c]++;
        end
        if (handshake && grant[m].circuit && (grant[m].ctx == 1'(c))) begin
          bucket[m][c] -= int'(circ_len[m][c]);
        end
      end
    end

    for (int unsigned c = 0; c < Contexts; c++) begin
      if (settle_last[m][c]) settle_shown[m][c] = circ_ready[m][c];
      settle_last[m][c] = settling[c] && (sched_settle[m][c] == 1);
      if (handshake && grant[m].circuit && (grant[m].ctx == 1'(c))) sched_settle[m][c] = 3;
      else if (sched_settle[m][c] != 0) sched_settle[m][c]--;
      last_backlog[m][c] = circ_backlog[m][c];
    end

    if (handshake) wait_left[m] = len - 1;
    else if (wait_left[m] != 0) wait_left[m]--;
    offer_out[m]  = grant_valid[m] && !grant_ready[m];
    last_grant[m] = grant[m];
  endtask

  // Closed loop: each requester holds a fixed number of tags, as the tag grant leaves them at
  // saturation, and always waits for more. A tag returns after the burst and the memory
  // latency, and the next burst goes to the next port, as sequential 4 KiB pages do.
  task automatic step_tags();
    for (int unsigned r = 0; r < Reqs; r++) begin
      for (int i = tag_release[r].size() - 1; i >= 0; i--) begin
        if (tag_release[r][i] <= cycle) begin
          tag_release[r].delete(i);
          tags_free[r]++;
        end
      end
      while (closed && (tags_free[r] != 0)) begin
        voq[next_port[r]][r].push_back(new_cmd(r));
        next_port[r] = (next_port[r] + 1) % Ports;
        tags_free[r]--;
      end
      tag_wait[r] <= closed && (tags_held[r] != 0);
    end
  endtask

  task automatic step_port(input int unsigned m);
    bit stall;

    // calendar of the next cycle, rebuilt when a context starts or ends
    for (int unsigned c = 0; c < Contexts; c++) begin
      bit member;
      member = ctx_on[m][c] || (backlog_beats[m][c] != 0);
      if (member != cal_member[m][c]) begin
        cal_member[m][c] = member;
        build_calendar(m);
      end
    end
    cal_ptr[m] = (cal_ptr[m] + 1) % CalSlots;
    cal_valid[m] <= cal_own[m][cal_ptr[m]] && cal_member[m][cal_second[m][cal_ptr[m]]];
    cal_ctx[m]   <= cal_second[m][cal_ptr[m]];

    // circuits: arrivals and burst formation as the memory bridge does it
    for (int unsigned c = 0; c < Contexts; c++) begin
      bit held;
      int unsigned len;
      held = grant_valid[m] && !grant_ready[m] && grant[m].circuit && (grant[m].ctx == 1'(c));
      if (grant_valid[m] && grant_ready[m] && grant[m].circuit && (grant[m].ctx == 1'(c))) begin
        backlog_beats[m][c] -= circ_len[m][c];
        burst_pos[m][c] = (burst_pos[m][c] + circ_len[m][c]) % 64;
        circ_age[m][c]  = 0;
        if (settle) bridge_settle[m][c] = 3;
      end
      if (ctx_on[m][c]) begin
        arrive_acc[m][c] += rate_num[m][c];
        if (arrive_acc[m][c] >= rate_den[m][c]) begin
          arrive_acc[m][c] -= rate_den[m][c];
          backlog_beats[m][c]++;
        end
      end
      if (backlog_beats[m][c] > max_backlog) max_backlog = backlog_beats[m][c];
      if (backlog_beats[m][c] != 0) circ_age[m][c]++;
      ctx[m][c].valid <= ctx_on[m][c] || (backlog_beats[m][c] != 0);
      ctx[m][c].retiring <= !ctx_on[m][c];
      ctx[m][c].stream <= StreamBits'(ctx_stream[m][c]);
      ctx[m][c].slots <= 5'(ctx_slots[m][c]);
      circ_backlog[m][c] <= BacklogBits'((backlog_beats[m][c] > BacklogMax) ? BacklogMax :
                                         backlog_beats[m][c]);
      if (!held) begin
        len = backlog_beats[m][c];
        if (len > 16) len = 16;
        if (len > 64 - burst_pos[m][c]) len = 64 - burst_pos[m][c];
        if (!eager && (len < 16) && (len != 64 - burst_pos[m][c]) && (circ_age[m][c] < 40)) begin
          len = 0;
        end
        // a context that shares its segment buffer's read port with other rings misses cycles
        if ((sparse_permille != 0) && ctx_sparse[m][c] &&
            ($urandom_range(0, 999) < sparse_permille)) begin
          len = 0;
        end
        // the bridge shows no burst of a context in the three cycles after its grant
        if (bridge_settle[m][c] != 0) begin
          bridge_settle[m][c]--;
          len = 0;
        end
        circ_ready[m][c] <= (len != 0);
        circ_len[m][c]   <= LenBits'(len);
      end
    end

    // requester queues
    for (int unsigned r = 0; r < Reqs; r++) begin
      bit popped;
      popped = grant_valid[m] && grant_ready[m] && !grant[m].circuit &&
          (grant[m].cmd.requester == ReqBits'(r));
      if (popped) gap_left[m][r] = head_gap;
      if (!closed && active[m][r] && (voq[m][r].size() < QueueDepth) && ($urandom_range(
              1, 100
          ) <= load_percent[m][r])) begin
        voq[m][r].push_back(new_cmd(r));
      end
      if (gap_left[m][r] != 0) begin
        gap_left[m][r]--;
        head_valid[m][r] <= 1'b0;
      end else begin
        if (!head_valid[m][r] || popped) head_since[m][r] = cycle + 1;
        head_valid[m][r] <= (voq[m][r].size() != 0);
        head_cmd[m][r]   <= (voq[m][r].size() != 0) ? voq[m][r][0] : '0;
      end
    end

    // memory stalls seen as grant ready low
    stall = 1'b0;
    if (refresh && (((cycle + refresh_phase[m]) % RefreshPeriod) < RefreshCycles)) stall = 1'b1;
    if (stall_left[m] != 0) begin
      stall_left[m]--;
      stall = 1'b1;
    end else if ($urandom_range(0, 999) < random_stall_permille) begin
      stall_left[m] = $urandom_range(1, 40);
    end
    if (stall) stall_cycles++;
    grant_ready[m] <= !stall;
  endtask

  // scenario helpers
  task automatic clear_counts();
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned r = 0; r < Reqs; r++) req_beats[m][r] = 0;
      for (int unsigned c = 0; c < Contexts; c++) circ_beats[m][c] = 0;
    end
  endtask

  task automatic base_settings();
    sw_cfg = '0;
    quantum_setting = 16;
    for (int unsigned r = 0; r < Reqs; r++) begin
      weight[r] = 1;
      max_head_wait[r] = 0;
    end
    for (int unsigned m = 0; m < Ports; m++) begin
      refresh_phase[m] = m * 900;
      for (int unsigned r = 0; r < Reqs; r++) begin
        active[m][r] = 1'b0;
        load_percent[m][r] = 100;
      end
      for (int unsigned c = 0; c < Contexts; c++) begin
        ctx_on[m][c] = 1'b0;
        ctx_slots[m][c] = 27;
        rate_num[m][c] = 5;
        rate_den[m][c] = 12;
        ctx_stream[m][c] = 2 * m + c;
        ctx_sparse[m][c] = 1'b1;
      end
    end
    eager = 1'b0;
    settle = 1'b0;
    random_len = 1'b0;
    refresh = 1'b0;
    random_stall_permille = 0;
    sparse_permille = 0;
    head_gap = 0;
    closed = 1'b0;
    for (int unsigned r = 0; r < Reqs; r++) begin
      tags_held[r] = 0;
      tags_free[r] = 0;
      next_port[r] = 0;
      tag_release[r].delete();
    end
    max_backlog = 0;
    rounds = 0;
    clear_counts();
  endtask

  task automatic apply_settings();
    for (int unsigned r = 0; r < Reqs; r++) sw_cfg.weight[r] = 8'(weight[r]);
    sw_cfg.quantum = 8'(quantum_setting);
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        cal_member[m][c] = ctx_on[m][c] || (backlog_beats[m][c] != 0);
      end
      build_calendar(m);
    end
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic full_circuits();
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned c = 0; c < Contexts; c++) ctx_on[m][c] = 1'b1;
    end
  endtask

  // share of each listed requester in the beats of the listed ports
  task automatic check_shares(input string name, input int unsigned window_index,
                              input bit use_port[Ports], input bit use_req[Reqs]);
    longint unsigned beats[Reqs];
    longint unsigned total;
    int unsigned weight_sum;
    string line;
    total = 0;
    weight_sum = 0;
    for (int unsigned r = 0; r < Reqs; r++) begin
      beats[r] = 0;
      for (int unsigned m = 0; m < Ports; m++) if (use_port[m]) beats[r] += req_beats[m][r];
      if (use_req[r]) begin
        total += beats[r];
        weight_sum += weight_of(r);
      end
    end
    line = $sformatf("%s window %0d: %0d beats", name, window_index, total);
    for (int unsigned r = 0; r < Reqs; r++) begin
      real ideal;
      real got;
      real error;
      if (!use_req[r]) continue;
      ideal = real'(weight_of(r)) / real'(weight_sum);
      got   = (total == 0) ? 0.0 : real'(beats[r]) / real'(total);
      error = (got - ideal) / ideal;
      line  = {line, $sformatf(", r%0d %0d (%.2f%%)", r, beats[r], 100.0 * error)};
      if ((error > ShareTolerance) || (error < -ShareTolerance)) begin
        fail($sformatf(
             "%s window %0d: requester %0d got %.4f of the leftover, share %.4f",
             name,
             window_index,
             r,
             got,
             ideal
             ));
      end
    end
    $display("%s", line);
  endtask

  task automatic check_circuits(input string name);
    if (max_backlog > BacklogLimit) begin
      fail($sformatf("%s: circuit backlog reached %0d beats", name, max_backlog));
    end
    for (int unsigned r = 0; r < Reqs; r++) begin
      if (max_head_wait[r] > HeadWaitLimit) begin
        fail($sformatf("%s: a head of requester %0d waited %0d cycles", name, r, max_head_wait[r]));
      end
    end
  endtask

  task automatic run_weighted(input string name, input bit circuits, input bit stalls,
                              input bit together, input int unsigned windows);
    bit all_ports[Ports];
    bit all_reqs [ Reqs];
    base_settings();
    weight[0] = 4;
    weight[1] = 2;
    weight[2] = 1;
    if (circuits) full_circuits();
    refresh = stalls;
    if (together) begin
      for (int unsigned m = 0; m < Ports; m++) refresh_phase[m] = 0;
    end
    random_len = 1'b1;
    for (int unsigned m = 0; m < Ports; m++) begin
      all_ports[m] = 1'b1;
      for (int unsigned r = 0; r < Reqs; r++) active[m][r] = 1'b1;
    end
    for (int unsigned r = 0; r < Reqs; r++) all_reqs[r] = 1'b1;
    apply_settings();
    reset_dut();
    repeat (Warmup) @(posedge clk);
    for (int unsigned w = 0; w < windows; w++) begin
      clear_counts();
      repeat (Window) @(posedge clk);
      check_shares(name, w, all_ports, all_reqs);
    end
    check_circuits(name);
    $display("%s: %0d rounds, backlog peak %0d, head wait peaks %0d %0d %0d", name, rounds,
             max_backlog, max_head_wait[0], max_head_wait[1], max_head_wait[2]);
  endtask

  // Shares at another QUANTUM. The shares follow the weights alone, and in saturation every
  // round moves about one quantum of each requester, so the beats per round follow the quanta.
  task automatic run_quantum(input string name, input int unsigned setting,
                             input int unsigned weights[Reqs], input int unsigned windows,
                             input int unsigned window_cycles);
    bit all_ports[Ports];
    bit all_reqs [ Reqs];
    base_settings();
    quantum_setting = setting;
    for (int unsigned r = 0; r < Reqs; r++) weight[r] = weights[r];
    full_circuits();
    random_len = 1'b1;
    for (int unsigned m = 0; m < Ports; m++) begin
      all_ports[m] = 1'b1;
      for (int unsigned r = 0; r < Reqs; r++) active[m][r] = 1'b1;
    end
    for (int unsigned r = 0; r < Reqs; r++) all_reqs[r] = 1'b1;
    apply_settings();
    reset_dut();
    repeat (Warmup) @(posedge clk);
    for (int unsigned w = 0; w < windows; w++) begin
      int unsigned rounds_before;
      longint unsigned total;
      int unsigned expected;
      real per_round;
      rounds_before = rounds;
      clear_counts();
      repeat (window_cycles) @(posedge clk);
      check_shares(name, w, all_ports, all_reqs);
      total = 0;
      expected = 0;
      for (int unsigned r = 0; r < Reqs; r++) begin
        expected += quantum_of(r);
        for (int unsigned m = 0; m < Ports; m++) total += req_beats[m][r];
      end
      per_round = real'(total) / real'((rounds == rounds_before) ? 1 : rounds - rounds_before);
      $display("%s window %0d: %0d rounds, %.1f beats per round, quanta sum %0d", name, w,
               rounds - rounds_before, per_round, expected);
      if ((per_round > (1.0 + RoundTolerance) * real'(expected)) ||
          (per_round < (1.0 - RoundTolerance) * real'(expected))) begin
        fail($sformatf(
             "%s window %0d: %.1f beats per round, quanta sum %0d", name, w, per_round, expected));
      end
    end
    check_circuits(name);
    $display("%s: %0d rounds, backlog peak %0d, head wait peaks %0d %0d %0d", name, rounds,
             max_backlog, max_head_wait[0], max_head_wait[1], max_head_wait[2]);
  endtask

  // a requester that stops sending leaves the others' throughput and their ratio in place
  task automatic run_stop(input int unsigned windows);
    bit all_ports[Ports];
    bit rest[Reqs];
    longint unsigned served_before[Reqs];
    longint unsigned served_after[Reqs];
    real ratio_before;
    real ratio_after;
    base_settings();
    weight[0] = 4;
    weight[1] = 2;
    weight[2] = 1;
    full_circuits();
    random_len = 1'b1;
    for (int unsigned m = 0; m < Ports; m++) begin
      all_ports[m] = 1'b1;
      for (int unsigned r = 0; r < Reqs; r++) active[m][r] = 1'b1;
    end
    rest[0] = 1'b1;
    rest[1] = 1'b0;
    rest[2] = 1'b1;
    apply_settings();
    reset_dut();
    repeat (Warmup) @(posedge clk);
    clear_counts();
    repeat (windows * Window) @(posedge clk);
    for (int unsigned r = 0; r < Reqs; r++) begin
      served_before[r] = 0;
      for (int unsigned m = 0; m < Ports; m++) served_before[r] += req_beats[m][r];
    end
    for (int unsigned m = 0; m < Ports; m++) active[m][1] = 1'b0;
    repeat (Warmup) @(posedge clk);
    for (int unsigned w = 0; w < windows; w++) begin
      clear_counts();
      repeat (Window) @(posedge clk);
      check_shares("stop", w, all_ports, rest);
    end
    clear_counts();
    repeat (windows * Window) @(posedge clk);
    for (int unsigned r = 0; r < Reqs; r++) begin
      served_after[r] = 0;
      for (int unsigned m = 0; m < Ports; m++) served_after[r] += req_beats[m][r];
    end
    for (int unsigned r = 0; r < Reqs; r += 2) begin
      if (real'(served_after[r]) < (1.0 - StopTolerance) * real'(served_before[r])) begin
        fail($sformatf(
             "stop: requester %0d fell from %0d to %0d beats", r, served_before[r], served_after[r]
             ));
      end
    end
    ratio_before = real'(served_before[0]) / real'(served_before[0] + served_before[2]);
    ratio_after  = real'(served_after[0]) / real'(served_after[0] + served_after[2]);
    $display("stop: host %0d -> %0d, pe1 %0d -> %0d beats, host share of the two %.4f -> %.4f",
             served_before[0], served_after[0], served_before[2], served_after[2], ratio_before,
             ratio_after);
    if ((ratio_after - ratio_before > StopTolerance * ratio_before) ||
        (ratio_before - ratio_after > StopTolerance * ratio_before)) begin
      fail("stop: the remaining requesters' ratio moved by 2% or more");
    end
    check_circuits("stop");
  endtask

  // a requester served alone on one port must not starve on another
  task automatic run_debt(input int unsigned windows);
    bit port0[Ports];
    bit pair [ Reqs];
    base_settings();
    weight[0] = 4;
    weight[1] = 2;
    weight[2] = 1;
    full_circuits();
    for (int unsigned m = 0; m < Ports; m++) port0[m] = (m == 0);
    pair[0] = 1'b1;
    pair[1] = 1'b0;
    pair[2] = 1'b1;
    active[0][0] = 1'b1;
    active[1][2] = 1'b1;
    apply_settings();
    reset_dut();
    repeat (DebtCycles) @(posedge clk);
    if (req_beats[1][2] == 0) fail("debt: pe1 was not served on port 1");
    active[0][2] = 1'b1;
    repeat (Warmup) @(posedge clk);
    for (int unsigned w = 0; w < windows; w++) begin
      clear_counts();
      repeat (Window) @(posedge clk);
      check_shares("debt", w, port0, pair);
    end
    check_circuits("debt");
  endtask

  // requesters held to their tags, with the tag wait shown to the schedulers
  task automatic run_closed(input string name, input bit stalls, input int unsigned windows);
    bit all_ports[Ports];
    bit all_reqs [ Reqs];
    base_settings();
    weight[0] = 4;
    weight[1] = 2;
    weight[2] = 1;
    full_circuits();
    refresh = stalls;
    for (int unsigned m = 0; m < Ports; m++) refresh_phase[m] = 0;
    random_len = 1'b1;
    for (int unsigned m = 0; m < Ports; m++) all_ports[m] = 1'b1;
    for (int unsigned r = 0; r < Reqs; r++) all_reqs[r] = 1'b1;
    apply_settings();
    reset_dut();
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned r = 0; r < Reqs; r++) voq[m][r].delete();
    end
    closed = 1'b1;
    tags_held[0] = 32;
    tags_held[1] = 21;
    tags_held[2] = 11;
    for (int unsigned r = 0; r < Reqs; r++) begin
      tags_free[r] = tags_held[r];
      next_port[r] = r;
    end
    repeat (Warmup) @(posedge clk);
    for (int unsigned w = 0; w < windows; w++) begin
      clear_counts();
      repeat (Window) @(posedge clk);
      check_shares(name, w, all_ports, all_reqs);
    end
    check_circuits(name);
    closed = 1'b0;
    for (int unsigned r = 0; r < Reqs; r++) tags_held[r] = 0;
    $display("%s: %0d rounds, backlog peak %0d, head wait peaks %0d %0d %0d", name, rounds,
             max_backlog, max_head_wait[0], max_head_wait[1], max_head_wait[2]);
  endtask

  // two 96 Gb/s circuits on every port, the requesters at 4:2:1 where active, and the bridge model
  // that shows bursts at once
  task automatic stall_turn_settings(input int unsigned sparse);
    base_settings();
    weight[0] = 4;
    weight[1] = 2;
    weight[2] = 1;
    full_circuits();
    eager = 1'b1;
    settle = 1'b1;
    random_len = 1'b1;
    sparse_permille = sparse;
  endtask

  // every port stalled at once, each stall 29 cycles later in a segment than the one before
  task automatic stall_turns(input int unsigned stalls, input int unsigned scaled);
    for (int unsigned k = 0; k < stalls; k++) begin
      for (int unsigned m = 0; m < Ports; m++) stall_left[m] = scaled;
      repeat (StallTurnPeriod + 29) @(posedge clk);
    end
  endtask

  // random traffic, weights, circuits, stalls and resets; protocol checks only
  // Two circuits at 96 Gb/s on every port, with or without the requesters at 4:2:1, and long
  // stalls, each 29 cycles later in a segment than the one before. The bridge model shows bursts
  // as soon as a beat is in and none in the three cycles after a grant. A stall is as long as a
  // stream at 96 Gb/s takes to fill the segment buffer up to the given margin, 585 cycles (1.3 us)
  // for 12 beats and 451 cycles (1 us) for 68 beats with the full configuration. With sparse set,
  // the bridge model also misses that many cycles in a thousand, as a context of a stream with
  // several rings does, and the requesters must get bursts while a context settles.
  task automatic run_stall_turns(input string name, input bit requesters, input int unsigned margin,
                                 input int unsigned stalls, input int unsigned sparse);
    int unsigned waits_before;
    int unsigned req_grants_before;
    int unsigned scaled;
    scaled = (Cfg.seg_buf_beats - margin) * 12 / 5;
    stall_turn_settings(sparse);
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned r = 0; r < Reqs; r++) active[m][r] = requesters;
    end
    apply_settings();
    reset_dut();
    repeat (Warmup) @(posedge clk);
    waits_before = circuit_waits;
    req_grants_before = settle_req_grants;
    stall_turns(stalls, scaled);
    check_circuits(name);
    if ((sparse == 0) && (max_backlog > Cfg.seg_buf_beats)) begin
      fail($sformatf(
           "%s: circuit backlog reached %0d beats of a %0d-beat segment buffer",
           name,
           max_backlog,
           Cfg.seg_buf_beats
           ));
    end
    if (circuit_waits == waits_before) fail($sformatf("%s: no port held a context back", name));
    if (requesters && (sparse != 0) && (settle_req_grants == req_grants_before)) begin
      fail($sformatf("%s: no requester burst was offered while a context formed its next burst",
                     name));
    end
    $display("%s: %0d stalls of %0d cycles, backlog peak %0d, %0d cycles held back, %0d %s",
             name, stalls, scaled, max_backlog, circuit_waits - waits_before,
             settle_req_grants - req_grants_before, "requester bursts while a context settled");
  endtask

  // The sparse stall turns with streams of several contexts: context 0 of ports 0 and 1 share one
  // stream, both contexts of port 2 share another, and context 1 of ports 0 and 1 and both of port
  // 3 keep a stream of their own. Only the shared contexts miss cycles.
  function automatic bit shared_layout(input int unsigned m, input int unsigned c);
    return (m == 2) || ((m < 2) && (c == 0));
  endfunction

  task automatic run_shared_turns(input string name, input int unsigned margin,
                                  input int unsigned stalls, input int unsigned sparse);
    int unsigned passes_before;
    int unsigned single_before;
    int unsigned scaled;
    scaled = (Cfg.seg_buf_beats - margin) * 12 / 5;
    stall_turn_settings(sparse);
    ctx_stream[1][0] = ctx_stream[0][0];
    ctx_stream[2][1] = ctx_stream[2][0];
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned c = 0; c < Contexts; c++) ctx_sparse[m][c] = shared_layout(m, c);
      for (int unsigned r = 0; r < Reqs; r++) active[m][r] = 1'b1;
    end
    apply_settings();
    reset_dut();

    // the case before leaves its backlogs in the peak until the reset reaches the models
    max_backlog = 0;
    repeat (Warmup) @(posedge clk);
    passes_before = shared_passes;
    single_before = single_waits;
    stall_turns(stalls, scaled);
    check_circuits(name);
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        if (circ_shared[m][c] != shared_layout(m, c)) begin
          fail($sformatf("%s: context %0d of port %0d not seen as %s", name, c, m,
                         circ_shared[m][c] ? "alone" : "shared"));
        end
      end
    end
    if (shared_passes == passes_before) begin
      fail($sformatf("%s: no burst was offered while a shared context would have waited", name));
    end
    if (single_waits == single_before) begin
      fail($sformatf("%s: no single-ring context waited beside a shared one", name));
    end
    $display("%s: %0d stalls of %0d cycles, backlog peak %0d, %0d %s, %0d %s", name, stalls,
             scaled, max_backlog, shared_passes - passes_before,
             "bursts offered while a shared context would have waited",
             single_waits - single_before,
             "cycles a single-ring context beside a shared one held back");
  endtask

  task automatic run_random(input int unsigned phases);
    base_settings();
    for (int unsigned phase = 0; phase < phases; phase++) begin
      for (int unsigned r = 0; r < Reqs; r++) weight[r] = $urandom_range(0, 6);
      case ($urandom_range(
          0, 3
      ))
        0: quantum_setting = 0;
        1: quantum_setting = 16;
        2: quantum_setting = $urandom_range(1, 64);
        default: quantum_setting = $urandom_range(1, 255);
      endcase
      for (int unsigned m = 0; m < Ports; m++) begin
        for (int unsigned r = 0; r < Reqs; r++) begin
          active[m][r] = $urandom_range(0, 2) != 0;
          load_percent[m][r] = $urandom_range(5, 100);
        end
        for (int unsigned c = 0; c < Contexts; c++) begin
          ctx_on[m][c] = $urandom_range(0, 2) != 0;
          ctx_slots[m][c] = $urandom_range(1, 27);
          rate_num[m][c] = $urandom_range(1, 6);
          rate_den[m][c] = 12;
        end
      end
      eager = 1'($urandom_range(0, 1));
      settle = 1'($urandom_range(0, 1));
      random_len = 1'b1;
      refresh = 1'($urandom_range(0, 1));
      random_stall_permille = $urandom_range(0, 20);
      sparse_permille = $urandom_range(0, 1) ? 0 : $urandom_range(0, 400);
      head_gap = $urandom_range(0, 2);
      @(negedge clk);
      apply_settings();
      if (phase == 0 || ($urandom_range(0, 2) == 0)) reset_dut();
      repeat ($urandom_range(2000, 6000)) @(posedge clk);
    end
    // reset under traffic, then traffic in the first cycle after it
    for (int unsigned m = 0; m < Ports; m++)
      for (int unsigned r = 0; r < Reqs; r++) active[m][r] = 1;
    repeat (500) @(posedge clk);
    reset_dut();
    repeat (2000) @(posedge clk);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = $get_initial_random_seed();
    process::self().srandom(seed);
    errors = 0;
    cycle  = 0;
    for (int unsigned r = 0; r < Reqs; r++) next_tag[r] = '0;
    base_settings();
    apply_settings();
    rst_n = 1'b0;
    wrap_rst_n = 1'b0;
    repeat (3) @(posedge clk);
    wrap_rst_n <= 1'b1;

    run_weighted("weights", 1'b0, 1'b0, 1'b0, 3);
    run_weighted("weights, circuits", 1'b1, 1'b0, 1'b0, 4);
    run_weighted("weights, circuits, refresh", 1'b1, 1'b1, 1'b0, 4);
    run_weighted("weights, circuits, refresh together", 1'b1, 1'b1, 1'b1, 4);
    run_quantum("quantum 4", 4, '{4, 2, 1}, 3, Window);
    run_quantum("quantum 0", 0, '{4, 2, 1}, 3, Window);
    run_quantum("quantum 64", 64, '{4, 2, 1}, 3, 4 * Window);
    run_quantum("quantum 255", 255, '{4, 2, 1}, 2, 16 * Window);
    run_quantum("quantum 3", 3, '{4, 2, 1}, 3, Window);
    run_quantum("quantum 1", 1, '{4, 2, 1}, 3, Window);
    run_quantum("quantum 2, weights 1:1:2", 2, '{1, 1, 2}, 3, Window);
    run_stop(3);
    run_debt(4);
    run_closed("tags", 1'b0, 4);
    run_closed("tags, refresh", 1'b1, 4);
    run_stall_turns("stall turns", 1'b0, MarginLong, 8, 0);
    run_stall_turns("stall turns, requesters", 1'b1, MarginShort, 8, 0);
    run_stall_turns("stall turns, requesters, sparse bursts", 1'b1, Cfg.seg_buf_beats / 2, 8, 300);
    run_random(12);
    run_shared_turns("stall turns, requesters, sparse bursts, shared streams",
                     Cfg.seg_buf_beats / 2, 8, 300);
    wait (wrap_done);
    errors += wrap_errors;

    $display("refill rounds %0d, decisions between two eligible circuits %0d, aged grants %0d",
             rounds, decisions_both, aged_grants);
    $display("stall cycles %0d", stall_cycles);
    $display("requester grants without credit checked against the order %0d", unpaid_grants);
    if (decisions_both == 0) fail("no decision between two eligible circuits was seen");
    if (aged_grants == 0) fail("no aged head was seen");
    if (unpaid_grants == 0) fail("no requester grant without credit was seen");
    if (errors != 0) $fatal(1, "tb_crn_xbar_sched: %0d errors", errors);
    $display("TEST PASSED crn_xbar_sched seed=%0d", seed);
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_crn_xbar_sched: watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
