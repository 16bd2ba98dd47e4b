module crn_tb_lite (
    input logic clk_i,
    input logic rst_ni,
    output crn_pkg::crn_lite_req_t req_o,
    input crn_pkg::crn_lite_rsp_t rsp_i
);
  import crn_pkg::*;
  import crn_tb_pkg::*;

  int skew_max = 2;
  int ready_pct = 80;
  longint unsigned last_latency = 0;
  longint unsigned accesses = 0;
  bit busy = 0;
  int next_ticket = 0;
  int serving = 0;

  initial req_o = '0;

  // accesses are served in the order they were asked for
  task automatic lock();
    int ticket = next_ticket++;
    while (serving != ticket || busy) @(posedge clk_i);
    busy = 1;
  endtask

  function automatic void unlock();
    busy = 0;
    serving++;
  endfunction

  `include "crn_tb_lite_pipe.svh"

  task automatic write(input logic [31:0] addr, input logic [31:0] data, output logic [1:0] resp,
                       input logic [3:0] strb = 4'hf);
    int aw_delay = $urandom_range(skew_max);
    int w_delay = $urandom_range(skew_max);
    bit aw_done = 0;
    bit w_done = 0;
    longint unsigned start;
    bit locked = 0;
    while (pipe_closing) @(posedge clk_i);
    if (!pipe_on) begin
      lock();
      locked = 1;
    end
    // the pipelined manager may have taken the port while this access waited for it
    if (pipe_on) begin
      int id;
      if (locked) unlock();
      id = pipe_post(1, addr, data, strb);
      pipe_wait(id);
      resp = pipe[id].resp;
      last_latency = pipe[id].answered - pipe[id].offered;
      return;
    end
    req_o.aw_addr <= addr;
    req_o.aw_prot <= '0;
    req_o.w_data  <= data;
    req_o.w_strb  <= strb;
    req_o.b_ready <= 1'b0;
    if (aw_delay == 0) req_o.aw_valid <= 1'b1;
    if (w_delay == 0) req_o.w_valid <= 1'b1;
    start = cycle;
    while (!aw_done || !w_done) begin
      @(posedge clk_i);
      if (req_o.aw_valid && rsp_i.aw_ready) begin
        aw_done = 1;
        req_o.aw_valid <= 1'b0;
      end
      if (req_o.w_valid && rsp_i.w_ready) begin
        w_done = 1;
        req_o.w_valid <= 1'b0;
      end
      if (aw_delay > 0 && --aw_delay == 0) req_o.aw_valid <= 1'b1;
      if (w_delay > 0 && --w_delay == 0) req_o.w_valid <= 1'b1;
    end
    req_o.b_ready <= 1'b1;
    do @(posedge clk_i); while (!(rsp_i.b_valid && req_o.b_ready));
    resp = rsp_i.b_resp;
    req_o.b_ready <= 1'b0;
    last_latency = cycle - start;
    accesses++;
    unlock();
  endtask

  task automatic read(input logic [31:0] addr, output logic [31:0] data, output logic [1:0] resp);
    longint unsigned accepted = 0;
    bit locked = 0;
    while (pipe_closing) @(posedge clk_i);
    if (!pipe_on) begin
      lock();
      locked = 1;
    end
    if (pipe_on) begin
      int id;
      if (locked) unlock();
      id = pipe_post(0, addr);
      pipe_wait(id);
      data = pipe[id].rdata;
      resp = pipe[id].resp;
      last_latency = pipe[id].answered - pipe[id].taken;
      return;
    end
    req_o.ar_addr  <= addr;
    req_o.ar_prot  <= '0;
    req_o.ar_valid <= 1'b1;
    req_o.r_ready  <= 1'b0;
    do @(posedge clk_i); while (!rsp_i.ar_ready);
    accepted = cycle;
    req_o.ar_valid <= 1'b0;
    req_o.r_ready  <= 1'b1;
    do begin
      @(posedge clk_i);
      if (!(rsp_i.r_valid && req_o.r_ready)) req_o.r_ready <= $urandom_range(99) < ready_pct;
    end while (!(rsp_i.r_valid && req_o.r_ready));
    data = rsp_i.r_data;
    resp = rsp_i.r_resp;
    req_o.r_ready <= 1'b0;
    last_latency = cycle - accepted;
    accesses++;
    unlock();
  endtask

  // a write and a read offered together, the read `read_delay` cycles after the write
  task automatic write_read(input logic [31:0] waddr, input logic [31:0] wdata, input logic [3:0] wstrb,
                            input logic [31:0] raddr, input int read_delay, output logic [1:0] bresp,
                            output logic [31:0] rdata, output logic [1:0] rresp);
    bit b_done = 0;
    bit r_done = 0;
    int delay = read_delay;
    lock();
    req_o.aw_addr  <= waddr;
    req_o.aw_prot  <= '0;
    req_o.w_data   <= wdata;
    req_o.w_strb   <= wstrb;
    req_o.ar_addr  <= raddr;
    req_o.ar_prot  <= '0;
    req_o.aw_valid <= 1'b1;
    req_o.w_valid  <= 1'b1;
    req_o.b_ready  <= 1'b1;
    req_o.r_ready  <= 1'b1;
    if (delay == 0) req_o.ar_valid <= 1'b1;
    while (!b_done || !r_done) begin
      @(posedge clk_i);
      if (req_o.aw_valid && rsp_i.aw_ready) req_o.aw_valid <= 1'b0;
      if (req_o.w_valid && rsp_i.w_ready) req_o.w_valid <= 1'b0;
      if (req_o.ar_valid && rsp_i.ar_ready) req_o.ar_valid <= 1'b0;
      if (req_o.b_ready && rsp_i.b_valid) begin
        b_done = 1;
        bresp = rsp_i.b_resp;
        req_o.b_ready <= 1'b0;
      end
      if (req_o.r_ready && rsp_i.r_valid) begin
        r_done = 1;
        rdata = rsp_i.r_data;
        rresp = rsp_i.r_resp;
        req_o.r_ready <= 1'b0;
      end
      if (delay > 0 && --delay == 0) req_o.ar_valid <= 1'b1;
      // held up each cycle, because the access before may have lowered them in the cycle this began
      if (!b_done) req_o.b_ready <= 1'b1;
      if (!r_done) req_o.r_ready <= 1'b1;
    end
    accesses += 2;
    unlock();
  endtask

  // ready and valid of the subordinate must not drop without a handshake
  logic r_valid_q;
  logic b_valid_q;
  logic r_ready_q;
  logic b_ready_q;
  crn_lite_rsp_t rsp_q;
  always @(posedge clk_i) begin
    if (rst_ni && r_valid_q && !r_ready_q)
      tb_check(rsp_i.r_valid && rsp_i.r_data == rsp_q.r_data && rsp_i.r_resp == rsp_q.r_resp,
               "register R changed before ready");
    if (rst_ni && b_valid_q && !b_ready_q)
      tb_check(rsp_i.b_valid && rsp_i.b_resp == rsp_q.b_resp, "register B changed before ready");
    r_valid_q <= rsp_i.r_valid && rst_ni;
    b_valid_q <= rsp_i.b_valid && rst_ni;
    r_ready_q <= req_o.r_ready;
    b_ready_q <= req_o.b_ready;
    rsp_q <= rsp_i;
  end

endmodule
