module tb_gate;
  import crn_pkg::*;

  localparam crn_cfg_t Cfg = CrnCfgFull;
  localparam int A = Cfg.acq_ports;
  localparam int M = Cfg.mem_ports;
  localparam int P = Cfg.pe_ports;
  localparam int ResetCycles = 16;
  localparam int CheckCycles = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  crn_acq_credit_t [A-1:0] acq_credit;
  logic [A-1:0] acq_ctl_valid;
  crn_acq_ctl_t [A-1:0] acq_ctl;
  logic [P-1:0] pe_valid;
  logic [P-1:0][511:0] pe_data;
  crn_pe_side_t [P-1:0] pe_side;
  crn_sub_rsp_t host_rsp;
  crn_sub_rsp_t [P-1:0] pe_rsp;
  crn_lite_rsp_t reg_rsp;
  logic [2:0] irq;
  crn_mem_req_t [M-1:0] mem_req;
  logic [ContainResets-1:0] port_rst_n;

  always #1 clk = ~clk;

  // every input idle and known, the registers left at x
  crn_switch dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .acq_valid_i     ('0),
      .acq_data_i      ('0),
      .acq_side_i      ('0),
      .acq_credit_o    (acq_credit),
      .acq_ctl_valid_o (acq_ctl_valid),
      .acq_ctl_o       (acq_ctl),
      .acq_ctl_credit_i('0),
      .pe_valid_o      (pe_valid),
      .pe_data_o       (pe_data),
      .pe_side_o       (pe_side),
      .pe_credit_i     ('0),
      .host_req_i      ('0),
      .host_rsp_o      (host_rsp),
      .pe_req_i        ('0),
      .pe_rsp_o        (pe_rsp),
      .reg_req_i       ('0),
      .reg_rsp_o       (reg_rsp),
      .irq_o           (irq),
      .mem_req_o       (mem_req),
      .mem_rsp_i       ('0),
      .trig_valid_i    (1'b0),
      .trig_event_i    ('0),
      .port_rst_no     (port_rst_n)
  );

  // payloads: the contents of a message or an AXI channel, which mean nothing while its valid is low
  crn_acq_ctl_t [A-1:0] acq_ctl_control;
  crn_sub_rsp_t host_rsp_control;
  crn_sub_rsp_t [P-1:0] pe_rsp_control;
  crn_mem_req_t [M-1:0] mem_req_control;

  function automatic crn_sub_rsp_t sub_rsp_control(crn_sub_rsp_t rsp);
    sub_rsp_control = rsp;
    sub_rsp_control.b.id = '0;
    sub_rsp_control.b.resp = '0;
    sub_rsp_control.r.id = '0;
    sub_rsp_control.r.data = '0;
    sub_rsp_control.r.resp = '0;
    sub_rsp_control.r.last = '0;
  endfunction

  always_comb begin
    acq_ctl_control = acq_ctl;
    for (int p = 0; p < A; p++) acq_ctl_control[p].data = '0;
    host_rsp_control = sub_rsp_control(host_rsp);
    for (int e = 0; e < P; e++) pe_rsp_control[e] = sub_rsp_control(pe_rsp[e]);
    mem_req_control = mem_req;
    for (int m = 0; m < M; m++) begin
      mem_req_control[m].aw = '0;
      mem_req_control[m].w  = '0;
      mem_req_control[m].ar = '0;
    end
  end

  int cycle = 0;
  int errors = 0;
  int unknown[string];

  task automatic check_known(string name, logic [4095:0] value, int bits);
    for (int b = 0; b < bits; b++) begin
      if ($isunknown(value[b])) begin
        errors++;
        if (!unknown.exists(name)) begin
          unknown[name] = 0;
          $display("x after reset: %s bit %0d, first seen at cycle %0d", name, b, cycle);
        end
        unknown[name]++;
      end
    end
  endtask

  always @(posedge clk) cycle++;

  initial begin
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (CheckCycles) begin
      @(negedge clk);
      check_known("acq_credit_o", 4096'(acq_credit), $bits(acq_credit));
      check_known("acq_ctl_valid_o", 4096'(acq_ctl_valid), $bits(acq_ctl_valid));
      check_known("acq_ctl_o", 4096'(acq_ctl_control), $bits(acq_ctl_control));
      check_known("pe_valid_o", 4096'(pe_valid), $bits(pe_valid));
      check_known("pe_side_o", 4096'(pe_side), $bits(pe_side));
      check_known("host_rsp_o", 4096'(host_rsp_control), $bits(host_rsp_control));
      check_known("pe_rsp_o", 4096'(pe_rsp_control), $bits(pe_rsp_control));
      check_known("reg_rsp_o", 4096'(reg_rsp), $bits(reg_rsp));
      check_known("irq_o", 4096'(irq), $bits(irq));
      check_known("mem_req_o", 4096'(mem_req_control), $bits(mem_req_control));
      check_known("port_rst_no", 4096'(port_rst_n), $bits(port_rst_n));
    end
    foreach (unknown[name]) $display("%s: %0d unknown bit-cycles", name, unknown[name]);
    if (errors != 0)
      $error("%0d output bits unknown in the %0d cycles after reset", errors, CheckCycles);
    else $display("gate reset: every control output known for %0d cycles after reset", CheckCycles);
    $finish;
  end

endmodule
