module tb_top;
  import crn_pkg::*;
  import crn_tb_pkg::*;

  localparam crn_cfg_t Cfg = CrnCfgFull;
  localparam int A = Cfg.acq_ports;
  localparam int M = Cfg.mem_ports;
  localparam int P = Cfg.pe_ports;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic [A-1:0] acq_valid;
  logic [A-1:0][511:0] acq_data;
  crn_acq_side_t [A-1:0] acq_side;
  crn_acq_credit_t [A-1:0] acq_credit;
  logic [A-1:0] acq_ctl_valid;
  crn_acq_ctl_t [A-1:0] acq_ctl;
  logic [A-1:0] acq_ctl_credit;
  logic [P-1:0] pe_valid;
  logic [P-1:0][511:0] pe_data;
  crn_pe_side_t [P-1:0] pe_side;
  crn_pe_credit_t [P-1:0] pe_credit;
  crn_sub_req_t host_req;
  crn_sub_rsp_t host_rsp;
  crn_sub_req_t [P-1:0] pe_req;
  crn_sub_rsp_t [P-1:0] pe_rsp;
  crn_lite_req_t reg_req;
  crn_lite_rsp_t reg_rsp;
  logic [2:0] irq;
  crn_mem_req_t [M-1:0] mem_req;
  crn_mem_rsp_t [M-1:0] mem_rsp;
  logic trig_valid;
  logic [63:0] trig_event;
  logic [13:0] port_rst_n;

  string test_name = "";
  int seed = 0;
  longint unsigned max_cycles = 200000;
  bit max_cycles_forced = 0;

  always #1 clk = ~clk;

  // sampled values never race with the cycle count
  always @(negedge clk) cycle++;

  crn_switch #(
      .Cfg(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .acq_valid_i(acq_valid),
      .acq_data_i(acq_data),
      .acq_side_i(acq_side),
      .acq_credit_o(acq_credit),
      .acq_ctl_valid_o(acq_ctl_valid),
      .acq_ctl_o(acq_ctl),
      .acq_ctl_credit_i(acq_ctl_credit),
      .pe_valid_o(pe_valid),
      .pe_data_o(pe_data),
      .pe_side_o(pe_side),
      .pe_credit_i(pe_credit),
      .host_req_i(host_req),
      .host_rsp_o(host_rsp),
      .pe_req_i(pe_req),
      .pe_rsp_o(pe_rsp),
      .reg_req_i(reg_req),
      .reg_rsp_o(reg_rsp),
      .irq_o(irq),
      .mem_req_o(mem_req),
      .mem_rsp_i(mem_rsp),
      .trig_valid_i(trig_valid),
      .trig_event_i(trig_event),
      .port_rst_no(port_rst_n)
  );

  for (genvar p = 0; p < A; p++) begin : g_acq
    crn_tb_acq #(
        .Port(p)
    ) u_acq (
        .clk_i(clk),
        .rst_ni(rst_n),
        .port_rst_ni(port_rst_n[p]),
        .link_valid_o(acq_valid[p]),
        .link_data_o(acq_data[p]),
        .link_side_o(acq_side[p]),
        .link_credit_i(acq_credit[p]),
        .ctl_valid_i(acq_ctl_valid[p]),
        .ctl_i(acq_ctl[p]),
        .ctl_credit_o(acq_ctl_credit[p])
    );
  end

  for (genvar m = 0; m < M; m++) begin : g_mem
    crn_tb_mem #(
        .Port(m)
    ) u_mem (
        .clk_i (clk),
        .rst_ni(rst_n),
        .port_rst_ni(port_rst_n[10+m]),
        .req_i (mem_req[m]),
        .rsp_o (mem_rsp[m])
    );
  end

  crn_tb_axi #(
      .Requester(0)
  ) u_host (
      .clk_i (clk),
      .rst_ni(rst_n),
      .port_rst_ni(1'b1),
      .req_o (host_req),
      .rsp_i (host_rsp)
  );

  for (genvar e = 0; e < P; e++) begin : g_pe
    crn_tb_axi #(
        .Requester(e + 1)
    ) u_axi (
        .clk_i (clk),
        .rst_ni(rst_n),
        .port_rst_ni(port_rst_n[8+e]),
        .req_o (pe_req[e]),
        .rsp_i (pe_rsp[e])
    );

    crn_tb_pe #(
        .Port(e)
    ) u_pe (
        .clk_i(clk),
        .rst_ni(rst_n),
        .port_rst_ni(port_rst_n[8+e]),
        .valid_i(pe_valid[e]),
        .data_i(pe_data[e]),
        .side_i(pe_side[e]),
        .credit_o(pe_credit[e])
    );
  end

  crn_tb_lite u_lite (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (reg_req),
      .rsp_i (reg_rsp)
  );

  crn_tb_trig u_trig (
      .clk_i(clk),
      .rst_ni(rst_n),
      .trig_valid_o(trig_valid),
      .trig_event_o(trig_event)
  );

  crn_tb_cover #(
      .A(A),
      .M(M),
      .P(P)
  ) u_cover (
      .clk_i(clk),
      .rst_ni(rst_n),
      .acq_valid_i(acq_valid),
      .acq_data_i(acq_data),
      .acq_side_i(acq_side),
      .acq_ctl_valid_i(acq_ctl_valid),
      .acq_ctl_i(acq_ctl),
      .sub_req_i({pe_req, host_req}),
      .sub_rsp_i({pe_rsp, host_rsp}),
      .mem_req_i(mem_req),
      .mem_rsp_i(mem_rsp),
      .reg_req_i(reg_req),
      .reg_rsp_i(reg_rsp),
      .port_rst_ni(port_rst_n)
  );

  crn_tb_stats #(
      .A(A),
      .M(M),
      .P(P)
  ) u_stats (
      .clk_i(clk),
      .rst_ni(rst_n),
      .acq_valid_i(acq_valid),
      .acq_data_i(acq_data),
      .acq_side_i(acq_side),
      .acq_credit_i(acq_credit),
      .acq_ctl_valid_i(acq_ctl_valid),
      .acq_ctl_i(acq_ctl),
      .pe_valid_i(pe_valid),
      .pe_data_i(pe_data),
      .pe_side_i(pe_side),
      .sub_req_i({pe_req, host_req}),
      .sub_rsp_i({pe_rsp, host_rsp}),
      .reg_req_i(reg_req),
      .reg_rsp_i(reg_rsp),
      .mem_req_i(mem_req),
      .mem_rsp_i(mem_rsp),
      .port_rst_ni(port_rst_n)
  );

  crn_tb_load #(
      .M(M),
      .R(P + 1)
  ) u_load (
      .clk_i(clk),
      .rst_ni(rst_n),
      .sub_req_i({pe_req, host_req}),
      .sub_rsp_i({pe_rsp, host_rsp}),
      .mem_req_i(mem_req),
      .mem_rsp_i(mem_rsp),
      .mem_rst_ni(port_rst_n[13:10])
  );

  // the clock edge that ends cycle 0 after a global reset
  longint unsigned reset_edge_cycle = 0;
  logic rst_seen = 1'b0;
  always @(posedge clk) begin
    if (rst_n && !rst_seen) reset_edge_cycle = cycle;
    rst_seen <= rst_n;
  end

  // handshake and credit signals are known on both sides outside reset
  always @(posedge clk) begin
    if (rst_n && rst_seen) begin
      if ($isunknown(
              {
                acq_valid,
                acq_side,
                acq_ctl_credit,
                pe_credit,
                host_req,
                pe_req,
                reg_req,
                trig_valid
              }
          ))
        tb_fail("testbench drives an unknown value into the switch");
      if ($isunknown({acq_credit, acq_ctl_valid, pe_valid, irq, port_rst_n}))
        tb_fail("unknown value on an acquisition, processing or interrupt output");
      for (int m = 0; m < M; m++)
      if ($isunknown(
              {
                mem_req[m].aw_valid,
                mem_req[m].w_valid,
                mem_req[m].ar_valid,
                mem_req[m].b_ready,
                mem_req[m].r_ready
              }
          ))
        tb_fail($sformatf("unknown valid or ready on memory port %0d", m));
      if ($isunknown(
              {
                host_rsp.aw_ready,
                host_rsp.w_ready,
                host_rsp.ar_ready,
                host_rsp.b_valid,
                host_rsp.r_valid,
                reg_rsp.aw_ready,
                reg_rsp.w_ready,
                reg_rsp.ar_ready,
                reg_rsp.b_valid,
                reg_rsp.r_valid
              }
          ))
        tb_fail("unknown valid or ready on the host or register port");
    end
  end

  // beats accepted and not yet written, the segment buffer as the ports show it
  longint unsigned backlog[A];
  longint unsigned peak_backlog[A];
  always @(posedge clk) begin
    for (int s = 0; s < A; s++) begin
      backlog[s] = longint'(crn_model_query(s, QAccepted) - crn_model_query(s, QWritten));
      if (backlog[s] > peak_backlog[s]) peak_backlog[s] = backlog[s];
    end
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      dump_state();
      $fatal(1, "watchdog: test %s passed %0d cycles", test_name, max_cycles);
    end
  end

  // port resets seen, for the tests that expect containment
  int port_resets[14];
  logic [13:0] port_rst_q = '1;
  always @(posedge clk) begin
    if (!rst_n) begin
      port_rst_q <= '1;
    end else begin
      for (int r = 0; r < 14; r++) if (port_rst_q[r] && !port_rst_n[r]) port_resets[r]++;
      port_rst_q <= port_rst_n;
    end
  end

  `include "crn_tb_util.svh"
  `include "crn_tb_tests.svh"
  `include "crn_tb_tests_contain.svh"
  `include "crn_tb_tests_contain_more.svh"
  `include "crn_tb_tests_host.svh"
  `include "crn_tb_tests_stats.svh"
  `include "crn_tb_tests_pe.svh"
  `include "crn_tb_tests_cover.svh"
  `include "crn_tb_tests_vfail.svh"
  `include "crn_tb_tests_rings.svh"
  `include "crn_tb_tests_rings_b.svh"
  `include "crn_tb_tests_rings_gaps.svh"
  `include "crn_tb_tests_rings_last.svh"
  `include "crn_tb_tests_rings_lost.svh"
  `include "crn_tb_tests_teardown.svh"
  `include "crn_tb_tests_share_design.svh"
  `include "crn_tb_tests_mem_wait.svh"
  `include "crn_tb_tests_sched.svh"
  `include "crn_tb_tests_teardown_more.svh"
  `include "crn_tb_tests_handover.svh"
  `include "crn_tb_tests_trig_clear.svh"

  // the models exist before the reset that starts them
  initial begin
    for (int p = 0; p < A; p++) acq_h[p] = new(p);
    for (int m = 0; m < M; m++) mem_h[m] = new(m);
    for (int r = 0; r < 3; r++) axi_h[r] = new(r);
    for (int e = 0; e < P; e++) pe_h[e] = new(e);
    rst_n = 1'b0;
    @(posedge clk);
    seed = $get_initial_random_seed();
    void'($value$plusargs("test=%s", test_name));
    max_cycles_forced = $value$plusargs("max_cycles=%d", max_cycles);
    crn_model_init(seed);
    $display("test %s seed=%0d", test_name, seed);

    // the forked test takes its seed from this process, whose own seed shifts with every static
    // process declared ahead of it, so seed it again from the seed and the test's name alone
    process::self().srandom(int'(test_seed(seed, test_name)));

    begin
      bit contain_test;
      bit known;
      run_rings_test(test_name, contain_test);
      if (!contain_test) run_rings_b_test(test_name, contain_test);
      if (!contain_test) run_rings_gaps_test(test_name, contain_test);
      if (!contain_test) run_rings_last_test(test_name, contain_test);
      if (!contain_test) run_rings_lost_test(test_name, contain_test);
      if (!contain_test) run_teardown_test(test_name, contain_test);
      if (!contain_test) run_sched_test(test_name, contain_test);
      if (!contain_test) run_teardown_more_test(test_name, contain_test);
      if (!contain_test) run_handover_test(test_name, contain_test);
      if (!contain_test) run_contain(test_name, contain_test);
      if (!contain_test) run_contain_more(test_name, contain_test);
      if (!contain_test) run_host_test(test_name, contain_test);
      if (!contain_test) run_vfail_test(test_name, contain_test);
      if (!contain_test) run_share_design_test(test_name, contain_test);
      if (!contain_test) run_mem_wait_test(test_name, contain_test);
      if (!contain_test) run_trig_clear_test(test_name, contain_test);
      if (!contain_test) begin
        if (is_stats_test(test_name)) run_stats_test(test_name);
        else begin
          run_test_pe(test_name, known);
          if (!known) run_test_cover(test_name, known);
          if (!known) run_test(test_name);
        end
      end
    end
    finish_test();
  end

endmodule
