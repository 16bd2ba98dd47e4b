module tb_crn_switch;
  import crn_pkg::*;

`ifdef CRN_SWITCH_FULL
  localparam crn_cfg_t Cfg = CrnCfgFull;
`else
  localparam crn_cfg_t Cfg = CrnCfgReduced;
`endif
  localparam int A = Cfg.acq_ports;
  localparam int M = Cfg.mem_ports;
  localparam int P = Cfg.pe_ports;
  localparam int Requesters = 3;
  localparam int Ids = 4;
  localparam int Outstanding = 12;
  localparam int BurstsEach = 300;
  localparam longint unsigned Region = 64'h1_0000_0000;
  localparam int RegionPages = 64;
  localparam longint unsigned CycleLimit = 150_000;
  localparam longint unsigned StallLimit = 20_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  int unsigned seed = 0;
  int errors = 0;
  int checks = 0;
  logic [63:0] rng_q = 64'd1;

  always #1 clk = ~clk;
  always @(negedge clk) cycle++;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  function automatic int unsigned rnd(int unsigned n);
    rng_q ^= rng_q << 13;
    rng_q ^= rng_q >> 7;
    rng_q ^= rng_q << 17;
    return n == 0 ? 0 : int'(rng_q % 64'(n));
  endfunction

  function automatic logic [63:0] mix(logic [63:0] x);
    x ^= x >> 30;
    x *= 64'hbf58_476d_1ce4_e5b9;
    x ^= x >> 27;
    x *= 64'h94d0_49bb_1331_11eb;
    x ^= x >> 31;
    return x;
  endfunction

  // contents of a line never written, by memory port and port-local line
  function automatic logic [511:0] fill_line(int port, longint unsigned line);
    logic [511:0] d;
    for (int w = 0; w < 8; w++) d[64*w+:64] = mix({line[55:0], 5'(port), 3'(w)});
    return d;
  endfunction

  // write data of beat n of a requester's burst
  function automatic logic [511:0] write_line(int requester, int serial, int n);
    logic [511:0] d;
    for (int w = 0; w < 8; w++)
    d[64*w+:64] = mix({8'hd7, 8'(requester), 24'(serial), 8'(n), 16'(w)});
    return d;
  endfunction

  // address map: bits 13:12 select the port, the rest is the port-local address
  function automatic int port_of(longint unsigned address);
    return int'(address[13:12]);
  endfunction

  function automatic longint unsigned local_of(longint unsigned address);
    return {2'b00, address[63:14], address[11:0]};
  endfunction

  // ports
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
  crn_sub_req_t sub_req[Requesters];
  crn_sub_rsp_t sub_rsp[Requesters];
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

  // idle modules, engines, register port and trigger
  assign acq_valid = '0;
  assign acq_data = '0;
  assign acq_side = '0;
  assign acq_ctl_credit = '0;
  assign pe_credit = '0;
  assign reg_req = '0;
  assign trig_valid = 1'b0;
  assign trig_event = '0;
  for (genvar e = 0; e < P; e++) begin : g_pe
    assign pe_req[e] = sub_req[e+1];
    assign sub_rsp[e+1] = pe_rsp[e];
  end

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
      .host_req_i(sub_req[0]),
      .host_rsp_o(sub_rsp[0]),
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

  // expected memory by address line, and lines that a burst in flight reads or writes
  logic [511:0] expected_mem[longint unsigned];
  int busy_lines[longint unsigned];

  function automatic logic [511:0] expected_line(longint unsigned address);
    longint unsigned line = address >> 6;
    if (expected_mem.exists(line)) return expected_mem[line];
    return fill_line(port_of(address), local_of(address) >> 6);
  endfunction

  function automatic bit lines_free(longint unsigned addr, int len);
    for (int n = 0; n <= len; n++) if (busy_lines.exists((addr >> 6) + longint'(n))) return 0;
    return 1;
  endfunction

  function automatic void hold_lines(longint unsigned addr, int len, bit hold);
    for (int n = 0; n <= len; n++) begin
      longint unsigned line = (addr >> 6) + longint'(n);
      if (hold) busy_lines[line] = 1;
      else busy_lines.delete(line);
    end
  endfunction

  // requesters
  typedef struct {
    bit write;
    int id;
    longint unsigned addr;
    int len;
    int serial;
  } burst_t;

  burst_t read_todo[Requesters][$];
  burst_t write_todo[Requesters][$];
  burst_t read_out[Requesters][Ids][$];
  int read_beat[Requesters][Ids];
  burst_t write_data[Requesters][$];
  int write_beat[Requesters];
  burst_t write_resp[Requesters][Ids][$];
  int serial_next[Requesters];
  int reads_done[Requesters];
  int writes_done[Requesters];
  int beats_checked = 0;
  int ready_pct = 100;
  int valid_pct = 100;
  longint unsigned last_progress = 0;

  function automatic int in_flight(int r);
    int n = read_todo[r].size() + write_todo[r].size();
    for (int i = 0; i < Ids; i++) n += read_out[r][i].size() + write_resp[r][i].size();
    return n;
  endfunction

  function automatic crn_sub_ax_t ax_of(burst_t b);
    crn_sub_ax_t ax = '0;
    ax.id = SubIdBits'(b.id);
    ax.addr = AddrBits'(b.addr);
    ax.len = 8'(b.len);
    ax.size = 3'd6;
    ax.burst = 2'b01;
    return ax;
  endfunction

  function automatic void take_r(int r, crn_sub_r_t beat);
    burst_t b;
    int n;
    logic [511:0] want;
    if (beat.id >= SubIdBits'(Ids) || read_out[r][beat.id].size() == 0) begin
      fail($sformatf(
           "requester %0d: R beat of ID %0d with no read of that ID outstanding", r, beat.id));
      return;
    end
    b = read_out[r][beat.id][0];
    n = read_beat[r][beat.id];
    want = expected_line(b.addr + 64 * longint'(n));
    check(beat.data == want, $sformatf(
          "requester %0d: ID %0d read at %h beat %0d of %0d returned %h..., expected %h...",
          r,
          b.id,
          b.addr,
          n,
          b.len + 1,
          beat.data[63:0],
          want[63:0]
          ));
    check(beat.resp == RespOkay, $sformatf(
          "requester %0d: ID %0d read at %h beat %0d RRESP %0d", r, b.id, b.addr, n, beat.resp));
    check(beat.last == (n == b.len), $sformatf(
          "requester %0d: ID %0d read at %h beat %0d of %0d RLAST %0d",
          r,
          b.id,
          b.addr,
          n,
          b.len + 1,
          beat.last
          ));
    beats_checked++;
    if (n == b.len) begin
      void'(read_out[r][beat.id].pop_front());
      read_beat[r][beat.id] = 0;
      hold_lines(b.addr, b.len, 0);
      reads_done[r]++;
    end else begin
      read_beat[r][beat.id] = n + 1;
    end
  endfunction

  function automatic void take_b(int r, crn_sub_b_t rsp);
    burst_t b;
    if (rsp.id >= SubIdBits'(Ids) || write_resp[r][rsp.id].size() == 0) begin
      fail($sformatf("requester %0d: B of ID %0d with no write of that ID outstanding", r, rsp.id));
      return;
    end
    b = write_resp[r][rsp.id].pop_front();
    check(rsp.resp == RespOkay, $sformatf(
          "requester %0d: ID %0d write at %h BRESP %0d", r, b.id, b.addr, rsp.resp));
    for (int n = 0; n <= b.len; n++)
    expected_mem[(b.addr>>6)+longint'(n)] = write_line(r, b.serial, n);
    hold_lines(b.addr, b.len, 0);
    writes_done[r]++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < Requesters; r++) begin
        sub_req[r] <= '0;
        write_beat[r] = 0;
        for (int i = 0; i < Ids; i++) read_beat[r][i] = 0;
      end
    end else begin
      for (int r = 0; r < Requesters; r++) begin
        automatic crn_sub_req_t req = sub_req[r];
        automatic crn_sub_rsp_t rsp = sub_rsp[r];
        burst_t b;

        // handshakes of the cycle that ends at this edge
        if (req.ar_valid && rsp.ar_ready) begin
          b = read_todo[r].pop_front();
          read_out[r][b.id].push_back(b);
          req.ar_valid  = 1'b0;
          last_progress = cycle;
        end
        if (req.aw_valid && rsp.aw_ready) begin
          b = write_todo[r].pop_front();
          write_data[r].push_back(b);
          write_resp[r][b.id].push_back(b);
          req.aw_valid = 1'b0;
        end
        if (req.w_valid && rsp.w_ready) begin
          req.w_valid = 1'b0;
          if (write_beat[r] == write_data[r][0].len) begin
            void'(write_data[r].pop_front());
            write_beat[r] = 0;
          end else begin
            write_beat[r]++;
          end
        end
        if (req.r_ready && rsp.r_valid) begin
          take_r(r, rsp.r);
          last_progress = cycle;
        end
        if (req.b_ready && rsp.b_valid) begin
          take_b(r, rsp.b);
          last_progress = cycle;
        end

        // next offers, held until taken
        if (!req.ar_valid && read_todo[r].size() > 0 && rnd(100) < valid_pct) begin
          req.ar = ax_of(read_todo[r][0]);
          req.ar_valid = 1'b1;
        end
        if (!req.aw_valid && write_todo[r].size() > 0 && rnd(100) < valid_pct) begin
          req.aw = ax_of(write_todo[r][0]);
          req.aw_valid = 1'b1;
        end
        if (!req.w_valid && write_data[r].size() > 0 && rnd(100) < valid_pct) begin
          req.w.data  = write_line(r, write_data[r][0].serial, write_beat[r]);
          req.w.strb  = '1;
          req.w.last  = write_beat[r] == write_data[r][0].len;
          req.w_valid = 1'b1;
        end
        req.r_ready = rnd(100) < ready_pct;
        req.b_ready = rnd(100) < ready_pct;
        sub_req[r] <= req;
      end
    end
  end

  // memory models, one per port
  typedef struct {
    logic [7:0] id;
    longint unsigned addr;
    int len;
    longint unsigned due;
  } mem_burst_t;

  logic [511:0] store[longint unsigned];
  crn_mem_ax_t aw_wait[M][$];
  crn_w_t w_wait[M][$];
  mem_burst_t read_wait[M][$];
  mem_burst_t resp_wait[M][$];
  mem_burst_t read_cur[M];
  bit read_active[M];
  int read_sent[M];
  mem_burst_t resp_cur[M];
  bit resp_active[M];
  int mem_lat_min = 20;
  int mem_lat_max = 20;
  bit mem_reorder = 0;
  int mem_ready_pct = 100;
  int mem_reads[M];
  int mem_writes[M];

  function automatic logic [511:0] stored(int m, longint unsigned line);
    longint unsigned key = longint'(m) << 56 | line;
    if (store.exists(key)) return store[key];
    return fill_line(m, line);
  endfunction

  function automatic longint unsigned mem_due();
    return cycle + longint'(mem_lat_min) + longint'(rnd(mem_lat_max - mem_lat_min + 1));
  endfunction

  // the oldest due entry, or with reordering any due entry with no older one of its ID
  function automatic int pick(int m, bit reads);
    mem_burst_t q[$];
    int found[$];
    if (reads) q = read_wait[m];
    else q = resp_wait[m];
    for (int i = 0; i < q.size(); i++) begin
      bit older = 0;
      if (q[i].due > cycle) begin
        if (!mem_reorder) break;
        continue;
      end
      for (int k = 0; k < i; k++) if (q[k].id == q[i].id) older = 1;
      if (older) continue;
      found.push_back(i);
      if (!mem_reorder) break;
    end
    if (found.size() == 0) return -1;
    return found[rnd(found.size())];
  endfunction

  function automatic void check_ax(int m, crn_mem_ax_t ax, string kind);
    check(
        !ax.id[7] && ax.size == 3'd6 && ax.burst == 2'b01 && ax.len <= 8'd15 &&
              ax.addr[5:0] == 0 && (ax.addr[11:6] + 7'(ax.len)) < 7'd64,
        $sformatf(
        "memory port %0d: %s ID %h address %h length %0d size %0d burst %0d",
        m,
        kind,
        ax.id,
        ax.addr,
        ax.len + 1,
        ax.size,
        ax.burst
        ));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < M; m++) begin
        mem_rsp[m] <= '0;
        read_active[m] = 0;
        resp_active[m] = 0;
        read_sent[m]   = 0;
        aw_wait[m].delete();
        w_wait[m].delete();
        read_wait[m].delete();
        resp_wait[m].delete();
      end
    end else begin
      for (int m = 0; m < M; m++) begin
        automatic crn_mem_req_t req = mem_req[m];
        automatic crn_mem_rsp_t rsp = mem_rsp[m];
        int i;

        if (rsp.aw_ready && req.aw_valid) begin
          check_ax(m, req.aw, "AW");
          aw_wait[m].push_back(req.aw);
        end
        if (rsp.w_ready && req.w_valid) w_wait[m].push_back(req.w);
        if (rsp.ar_ready && req.ar_valid) begin
          check_ax(m, req.ar, "AR");
          read_wait[m].push_back('{req.ar.id, req.ar.addr, int'(req.ar.len), mem_due()});
        end
        if (rsp.r_valid && req.r_ready) begin
          if (read_sent[m] == read_cur[m].len) begin
            read_active[m] = 0;
            mem_reads[m]++;
          end
          read_sent[m]++;
        end
        if (rsp.b_valid && req.b_ready) resp_active[m] = 0;

        // a write burst is stored once its AW and every W beat are in
        while (aw_wait[m].size() > 0 && w_wait[m].size() > int'(aw_wait[m][0].len)) begin
          automatic crn_mem_ax_t aw = aw_wait[m].pop_front();
          for (int n = 0; n <= int'(aw.len); n++) begin
            automatic crn_w_t w = w_wait[m].pop_front();
            automatic longint unsigned line = (aw.addr >> 6) + longint'(n);
            automatic logic [511:0] data = stored(m, line);
            check(w.last == (n == int'(aw.len)), $sformatf(
                  "memory port %0d: write ID %h beat %0d of %0d WLAST %0d",
                  m,
                  aw.id,
                  n,
                  aw.len + 1,
                  w.last
                  ));
            for (int k = 0; k < 64; k++) if (w.strb[k]) data[8*k+:8] = w.data[8*k+:8];
            store[longint'(m)<<56|line] = data;
          end
          resp_wait[m].push_back('{aw.id, aw.addr, int'(aw.len), mem_due()});
          mem_writes[m]++;
        end

        if (!read_active[m]) begin
          i = pick(m, 1);
          if (i >= 0) begin
            read_cur[m] = read_wait[m][i];
            read_wait[m].delete(i);
            read_active[m] = 1;
            read_sent[m]   = 0;
          end
        end
        if (!resp_active[m]) begin
          i = pick(m, 0);
          if (i >= 0) begin
            resp_cur[m] = resp_wait[m][i];
            resp_wait[m].delete(i);
            resp_active[m] = 1;
          end
        end

        rsp = '0;
        rsp.r_valid = read_active[m];
        if (read_active[m]) begin
          rsp.r.id   = read_cur[m].id;
          rsp.r.data = stored(m, (read_cur[m].addr >> 6) + longint'(read_sent[m]));
          rsp.r.resp = RespOkay;
          rsp.r.last = read_sent[m] == read_cur[m].len;
        end
        rsp.b_valid = resp_active[m];
        rsp.b.id = resp_cur[m].id;
        rsp.b.resp = RespOkay;
        rsp.aw_ready = rnd(100) < mem_ready_pct;
        rsp.w_ready = rnd(100) < mem_ready_pct;
        rsp.ar_ready = rnd(100) < mem_ready_pct;
        mem_rsp[m] <= rsp;
      end
    end
  end

  // no port is contained, and no memory port sees a circuit burst
  bit watching = 0;
  always @(posedge clk) begin
    if (rst_n && watching) begin
      check(port_rst_n == '1, $sformatf("port reset %b asserted, a port was contained", ~port_rst_n
            ));
      for (int m = 0; m < M; m++)
      if (mem_req[m].aw_valid && mem_req[m].aw.id[7])
        fail($sformatf("memory port %0d: circuit write with no stream configured", m));
    end
  end

  always @(posedge clk) begin
    if (cycle > CycleLimit) $fatal(1, "cycle limit of %0d reached", CycleLimit);
    if (rst_n && cycle > last_progress + StallLimit)
      $fatal(1, "no handshake on R, B or AR for %0d cycles", StallLimit);
  end

  // one burst of a requester, on lines that no burst in flight uses
  task automatic queue_burst(int r, bit write, int id, longint unsigned addr, int len);
    burst_t b;
    b.write = write;
    b.id = id;
    b.addr = addr;
    b.len = len;
    b.serial = serial_next[r]++;
    hold_lines(addr, len, 1);
    if (write) write_todo[r].push_back(b);
    else read_todo[r].push_back(b);
  endtask

  // a random burst: one memory burst, several, or a read of the next page right after one that
  // ends its page, of the same ID, so that one ID spans two memory ports
  task automatic random_traffic(int r, int bursts);
    int sent = 0;
    while (sent < bursts) begin
      int kind = rnd(10);
      bit write = rnd(2) == 1;
      int id = rnd(Ids);
      int page = rnd(RegionPages - 1);
      int len = kind < 5 ? rnd(16) : 16 + rnd(48);
      int first = rnd(64 - len);
      longint unsigned addr = Region + 64'h1000 * longint'(page) + 64 * longint'(first);
      longint unsigned next = Region + 64'h1000 * longint'(page + 1);
      int next_len = rnd(16);
      while (in_flight(r) >= Outstanding) @(posedge clk);
      if (kind >= 8) begin
        len  = rnd(16);
        addr = next - 64 * longint'(len + 1);
        if (!lines_free(addr, len) || !lines_free(next, next_len)) begin
          @(posedge clk);
          continue;
        end
        queue_burst(r, 0, id, addr, len);
        queue_burst(r, 0, id, next, next_len);
        sent += 2;
      end else begin
        if (!lines_free(addr, len)) begin
          @(posedge clk);
          continue;
        end
        queue_burst(r, write, id, addr, len);
        sent++;
      end
    end
  endtask

  task automatic wait_idle(string what);
    longint unsigned start = cycle;
    bit busy = 1;
    while (busy && cycle - start < 40_000) begin
      @(posedge clk);
      busy = 0;
      for (int r = 0; r < Requesters; r++) if (in_flight(r) != 0) busy = 1;
    end
    check(!busy, $sformatf("%s: bursts still outstanding after 40000 cycles", what));
  endtask

  initial begin
    int reads_before;
    // a falling edge of the reset, whatever state the design starts in
    #1 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = $get_initial_random_seed();
    rng_q = 64'h2545_f491_4f6c_dd1d ^ (longint'(seed) * 64'h9e37_79b9);
    if (rng_q == 0) rng_q = 1;
    for (int r = 0; r < Requesters; r++) begin
      serial_next[r] = 0;
      reads_done[r]  = 0;
      writes_done[r] = 0;
    end
    for (int m = 0; m < M; m++) begin
      mem_reads[m]  = 0;
      mem_writes[m] = 0;
    end
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    watching = 1;

    // pe0 reads two lines of memory port 0 with ID 0 in consecutive cycles, and the memory
    // answers each in order 20 cycles after its AR
    queue_burst(1, 0, 0, 64'h2_0000_0000, 0);
    queue_burst(1, 0, 0, 64'h2_0000_0040, 0);
    wait_idle("two reads of pe0 with ID 0");
    check(reads_done[1] == 2, $sformatf("pe0 finished %0d of its two reads", reads_done[1]));
    $display("two reads of pe0 with ID 0 returned their own data");

    // random traffic of all three requesters, in-order memory first
    mem_lat_min = 10;
    mem_lat_max = 80;
    mem_ready_pct = 80;
    ready_pct = 90;
    valid_pct = 70;
    for (int phase = 0; phase < 2; phase++) begin
      mem_reorder  = phase == 1;
      reads_before = beats_checked;
      fork
        random_traffic(0, BurstsEach / 2);
        random_traffic(1, BurstsEach / 2);
        random_traffic(2, BurstsEach / 2);
      join
      wait_idle(
          mem_reorder ? "random traffic, reordered memory" : "random traffic, in-order memory");
      $display("%s memory: %0d read beats checked", mem_reorder ? "reordering" : "in-order",
               beats_checked - reads_before);
    end

    for (int r = 0; r < Requesters; r++)
    $display("requester %0d: %0d reads and %0d writes completed", r, reads_done[r], writes_done[r]);
    for (int m = 0; m < M; m++)
    $display("memory port %0d: %0d read and %0d write bursts", m, mem_reads[m], mem_writes[m]);
    for (int m = 0; m < M; m++)
    check(mem_reads[m] > 0 && mem_writes[m] > 0, $sformatf(
          "memory port %0d saw %0d read and %0d write bursts, the test needs both",
          m,
          mem_reads[m],
          mem_writes[m]
          ));
    check(beats_checked > 1000, $sformatf("only %0d read beats checked", beats_checked));
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("%0d checks, %0d read beats, %0d cycles", checks, beats_checked, cycle);
    $display("TEST PASSED crn_switch seed=%0d", seed);
    $finish;
  end

endmodule
