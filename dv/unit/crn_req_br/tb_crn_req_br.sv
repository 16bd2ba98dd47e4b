module tb_crn_req_br;
  import crn_pkg::*;

`ifdef CRN_REQ_BR_REDUCED
  localparam crn_cfg_t Cfg = CrnCfgReduced;
`else
  localparam crn_cfg_t Cfg = CrnCfgFull;
`endif
  localparam int Ports = int'(Cfg.mem_ports);
  localparam int Requester = 1;
  localparam int Ids = 1 << SubIdBits;
  localparam int Tags = int'(Cfg.mem_tags);
  localparam int MaxTags = int'(Cfg.req_max_tags);
  localparam int Slots = int'(Cfg.rob_slots);
  localparam int SlotBits = $clog2(Slots);
  localparam longint unsigned WindowBase = 64'h00_0800_0000;
  localparam longint unsigned WindowPages = 16;
  localparam longint unsigned ReadoutBase = 64'h00_0100_0000;
  localparam longint unsigned PageBytes = 4096;
  localparam int ReadoutBursts = 256;
  localparam int ReadoutPort = 1;
  // the latency that the reorder slots cover at one beat per cycle, 200 cycles with 32 slots
  localparam int ReadoutLatency = Slots * 16 * 200 / 512;
  localparam longint unsigned CycleLimit = 600_000;
  localparam int StallLimit = 8_000;

  // clock, reset, dut
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  crn_sub_req_t sub_req;
  crn_sub_rsp_t sub_rsp;
  logic tag_req;
  logic tag_write;
  logic [1:0] tag_port;
  logic [SlotBits-1:0] tag_slot;
  logic tag_gnt;
  logic [5:0] tag_id;
  logic [Ports-1:0] rob_valid;
  logic [Ports-1:0][SlotBits-1:0] rob_slot;
  logic [Ports-1:0][3:0] rob_beat;
  logic [Ports-1:0][DataBits-1:0] rob_data;
  logic [Ports-1:0][1:0] rob_resp;
  logic [Ports-1:0] bresp_valid;
  logic [Ports-1:0][5:0] bresp_tag;
  logic [Ports-1:0][1:0] bresp_resp;
  logic voq_valid;
  logic [1:0] voq_port;
  crn_mem_cmd_t voq_cmd;
  logic voq_ready;
  logic wdat_valid;
  logic [1:0] wdat_port;
  crn_w_t wdat;
  logic wdat_ready;
  crn_sw_cfg_t sw_cfg;
  logic req_fence;
  logic req_clear;
  logic req_quiet;

  crn_req_br #(
      .Cfg      (Cfg),
      .Requester(Requester)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .sub_req_i    (sub_req),
      .sub_rsp_o    (sub_rsp),
      .tag_req_o    (tag_req),
      .tag_write_o  (tag_write),
      .tag_port_o   (tag_port),
      .tag_slot_o   (tag_slot),
      .tag_gnt_i    (tag_gnt),
      .tag_id_i     (tag_id),
      .rob_valid_i  (rob_valid),
      .rob_slot_i   (rob_slot),
      .rob_beat_i   (rob_beat),
      .rob_data_i   (rob_data),
      .rob_resp_i   (rob_resp),
      .bresp_valid_i(bresp_valid),
      .bresp_tag_i  (bresp_tag),
      .bresp_resp_i (bresp_resp),
      .voq_valid_o  (voq_valid),
      .voq_port_o   (voq_port),
      .voq_cmd_o    (voq_cmd),
      .voq_ready_i  (voq_ready),
      .wdat_valid_o (wdat_valid),
      .wdat_port_o  (wdat_port),
      .wdat_o       (wdat),
      .wdat_ready_i (wdat_ready),
      .fence_i      (req_fence),
      .clear_i      (req_clear),
      .quiet_o      (req_quiet),
      .sw_cfg_i     (sw_cfg)
  );

  // random numbers, the same sequence in every simulator
  longint unsigned rng_q;

  function automatic int unsigned rnd(int unsigned n);
    rng_q ^= rng_q << 13;
    rng_q ^= rng_q >> 7;
    rng_q ^= rng_q << 17;
    return (n == 0) ? 0 : 32'(rng_q % 64'(n));
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction

  function automatic logic [DataBits-1:0] rnd_data();
    logic [DataBits-1:0] d;
    for (int w = 0; w < DataBits / 32; w++) begin
      d[w*32+:32] = rnd(32'hffff_ffff) ^ (rnd(2) << 31);
    end
    return d;
  endfunction

  // knobs of the current phase
  int unsigned p_aw = 80;
  int unsigned p_w = 80;
  int unsigned p_ar = 80;
  int unsigned p_r_ready = 70;
  int unsigned p_b_ready = 70;
  int unsigned p_grant = 60;
  int unsigned p_voq_ready = 70;
  int unsigned p_wdat_ready = 70;
  int unsigned p_beat = 80;
  int unsigned p_bresp = 70;
  int unsigned lat_min = 2;
  int unsigned lat_max = 60;
  int unsigned tag_cap = MaxTags;
  bit beats_in_order = 1'b0;
  bit gen_enable = 1'b0;
  int unsigned gen_rate = 40;
  int unsigned max_outstanding = 48;

  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  int unsigned seed;
  int errors = 0;

  int fence_offers = 0;
  int fence_rounds = 0;

  // fence model
  longint unsigned fence_start = 0;
  bit retired_model = 1'b0;
  int unsigned idle_cycles = 0;
  bit r_offer_prev = 1'b0;
  int r_offer_id = 0;
  bit b_offer_prev = 1'b0;
  int b_offer_id = 0;
  int fence_r_error = 0;
  int fence_r_bursts = 0;
  int fence_r_kept = 0;
  int fence_b_error = 0;
  int fence_b_kept = 0;
  int fence_w_dropped = 0;
  int fence_all_ports = 0;
  int fence_retired[5];
  int fence_drained[5];

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  // reference model of the memory seen through AXI4, byte by byte
  byte unsigned ref_mem[longint unsigned];
  bit unknown[longint unsigned];
  bit poison[longint unsigned];

  function automatic byte unsigned init_byte(longint unsigned addr);
    longint unsigned h;
    h = addr * 64'h9e37_79b9_7f4a_7c15;
    return 8'(h >> 56);
  endfunction

  function automatic byte unsigned ref_byte(longint unsigned addr);
    return ref_mem.exists(addr) ? ref_mem[addr] : init_byte(addr);
  endfunction

  function automatic bit poisoned(longint unsigned beat);
    return poison.exists(beat);
  endfunction

  // address and byte lanes of transfer n, after the AXI4 specification's formulas
  function automatic void transfer(input longint unsigned start, input int len, input int size,
                                   input int burst, input int n, output longint unsigned addr,
                                   output int lo, output int hi);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned wrap_bytes;
    longint unsigned boundary;
    bytes   = 64'd1 << size;
    aligned = (start / bytes) * bytes;
    if (burst == int'(BurstFixed)) begin
      addr = start;
    end else if (burst == int'(BurstIncr)) begin
      addr = (n == 0) ? start : aligned + longint'(n) * bytes;
    end else begin
      wrap_bytes = bytes * longint'(len + 1);
      boundary = (start / wrap_bytes) * wrap_bytes;
      addr = start + longint'(n) * bytes;
      if (addr >= boundary + wrap_bytes) addr -= wrap_bytes;
    end
    lo = int'(addr % 64);
    hi = int'((((addr / bytes) * bytes) + bytes - 1) % 64);
  endfunction

  function automatic logic [1:0] expected_error(longint unsigned start, int len, int size,
                                                int burst);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned last;
    if (size > 6 || burst == 3) return RespSlverr;
    bytes   = 64'd1 << size;
    aligned = (start / bytes) * bytes;
    if (burst == int'(BurstWrap)) begin
      if (!(len == 1 || len == 3 || len == 7 || len == 15) || start % bytes != 0) return RespSlverr;
    end
    if (burst == int'(BurstIncr)) begin
      last = aligned + longint'(len + 1) * bytes - 1;
      if ((last >> 12) != (start >> 12)) return RespSlverr;
    end
    if ((start >> 12) >= longint'(sw_cfg.mem_top_pages)) return RespDecerr;
    return RespOkay;
  endfunction

  // one AXI4 burst of the master
  class burst_c;
    bit write;
    int id;
    longint unsigned addr;
    int len;
    int size;
    int burst;
    logic [1:0] err;
    logic [1:0] exp_b;
    longint unsigned beats[$];
    logic [DataBits-1:0] data[$];
    logic [StrbBits-1:0] strb[$];
    logic [DataBits-1:0] exp_data[$];
    logic [StrbBits-1:0] exp_mask[$];
    logic [1:0] exp_resp[$];
    int done;
    bit first_after_reset;
    bit accepted;
  endclass

  typedef struct {
    logic [DataBits-1:0] data;
    logic [StrbBits-1:0] strb;
    logic last;
  } w_beat_t;

  burst_c aw_q[$];
  burst_c ar_q[$];
  w_beat_t w_q[$];
  burst_c w_owner[$];
  burst_c exp_r[Ids][$];
  burst_c exp_b[Ids][$];
  burst_c open_writes[$];
  int outstanding = 0;
  int wr_count[longint unsigned];
  int wr_owner[longint unsigned];
  int rd_count[longint unsigned];

  // coverage of the kinds of burst that completed
  int cov_kind[string];

  function automatic void tally(string kind);
    if (cov_kind.exists(kind)) cov_kind[kind]++;
    else cov_kind[kind] = 1;
  endfunction

  function automatic string kind_of(burst_c b);
    string s;
    s = b.write ? "wr" : "rd";
    if (b.err == RespSlverr) return {s, "_slverr_local"};
    if (b.err == RespDecerr) return {s, "_decerr"};
    case (b.burst)
      int'(BurstFixed): s = {s, "_fixed"};
      int'(BurstIncr): s = {s, "_incr"};
      default: s = {s, "_wrap"};
    endcase
    if (b.size < 6) s = {s, "_narrow"};
    if (b.addr % (64'd1 << b.size) != 0) s = {s, "_unaligned"};
    return s;
  endfunction

  function automatic bit fits(burst_c b);
    foreach (b.beats[i]) begin
      longint unsigned beat = b.beats[i];
      if (b.write) begin
        if (rd_count.exists(beat) && rd_count[beat] > 0) return 1'b0;
        if (wr_count.exists(beat) && wr_count[beat] > 0 && wr_owner[beat] != b.id) return 1'b0;
      end else if (wr_count.exists(beat) && wr_count[beat] > 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void hold_beats(burst_c b, int delta);
    foreach (b.beats[i]) begin
      longint unsigned beat = b.beats[i];
      if (b.write) begin
        if (!wr_count.exists(beat)) wr_count[beat] = 0;
        wr_count[beat] += delta;
        wr_owner[beat] = b.id;
      end else begin
        if (!rd_count.exists(beat)) rd_count[beat] = 0;
        rd_count[beat] += delta;
      end
    end
  endfunction

  function automatic burst_c new_burst(bit write, int id, longint unsigned addr, int len, int size,
                                       int burst);
    burst_c b;
    longint unsigned a;
    int lo;
    int hi;
    b = new;
    b.write = write;
    b.id = id;
    b.addr = addr;
    b.len = len;
    b.size = size;
    b.burst = burst;
    b.err = expected_error(addr, len, size, burst);
    b.done = 0;
    b.first_after_reset = 1'b0;
    b.accepted = 1'b0;
    if (b.err == RespOkay) begin
      for (int n = 0; n <= len; n++) begin
        transfer(addr, len, size, burst, n, a, lo, hi);
        if (b.beats.size() == 0 || b.beats[$] != a / 64) b.beats.push_back(a / 64);
      end
    end
    return b;
  endfunction

  // a burst is committed: the reference changes now, the expectations are queued
  function automatic void commit(burst_c b);
    longint unsigned a;
    longint unsigned beat;
    int lo;
    int hi;
    hold_beats(b, 1);
    outstanding++;
    if (b.write) begin
      b.exp_b = b.err;
      for (int n = 0; n <= b.len; n++) begin
        logic [DataBits-1:0] d;
        logic [StrbBits-1:0] s;
        d = rnd_data();
        s = '0;
        if (b.err == RespOkay) begin
          transfer(b.addr, b.len, b.size, b.burst, n, a, lo, hi);
          beat = a / 64;
          for (int l = lo; l <= hi; l++) begin
            s[l] = chance(85);
          end
          if (poisoned(beat)) begin
            b.exp_b = RespSlverr;
          end else begin
            for (int l = lo; l <= hi; l++) begin
              if (s[l]) begin
                ref_mem[beat*64+l] = d[l*8+:8];
                if (unknown.exists(beat * 64 + l)) unknown.delete(beat * 64 + l);
              end
            end
          end
        end else begin
          s = {StrbBits{1'b1}};
        end
        b.data.push_back(d);
        b.strb.push_back(s);
        // the bridge ignores WLAST, so it is sometimes wrong
        w_q.push_back('{data: d, strb: s, last: (n == b.len) ^ chance(2)});
        w_owner.push_back(b);
      end
      aw_q.push_back(b);
      exp_b[b.id].push_back(b);
      open_writes.push_back(b);
    end else begin
      for (int n = 0; n <= b.len; n++) begin
        logic [DataBits-1:0] d;
        logic [StrbBits-1:0] m;
        logic [1:0] r;
        d = '0;
        m = '0;
        r = b.err;
        if (b.err != RespOkay) begin
          m = {StrbBits{1'b1}};
        end else begin
          transfer(b.addr, b.len, b.size, b.burst, n, a, lo, hi);
          beat = a / 64;
          if (poisoned(beat)) begin
            r = RespSlverr;
          end else begin
            for (int l = lo; l <= hi; l++) begin
              if (!unknown.exists(beat * 64 + l)) begin
                d[l*8+:8] = ref_byte(beat * 64 + l);
                m[l] = 1'b1;
              end
            end
          end
        end
        b.exp_data.push_back(d);
        b.exp_mask.push_back(m);
        b.exp_resp.push_back(r);
      end
      ar_q.push_back(b);
      exp_r[b.id].push_back(b);
    end
  endfunction

  function automatic void retire(burst_c b);
    hold_beats(b, -1);
    outstanding--;
    last_progress = cycle;
    tally(kind_of(b));
    if (b.first_after_reset) tally(b.write ? "wr_first_after_reset" : "rd_first_after_reset");
    if (b.write) begin
      foreach (open_writes[i]) begin
        if (open_writes[i] == b) begin
          open_writes.delete(i);
          break;
        end
      end
    end
  endfunction

  // random bursts over a 64 KiB window whose top two pages lie above the memory top
  function automatic burst_c random_burst(bit write);
    int id;
    int burst;
    int size;
    int len;
    longint unsigned addr;
    longint unsigned bytes;
    longint unsigned offset;
    id = chance(70) ? int'(rnd(8)) : int'(rnd(Ids));
    case (rnd(
        100
    )) inside
      [0 : 54]:  burst = int'(BurstIncr);
      [55 : 79]: burst = int'(BurstWrap);
      [80 : 97]: burst = int'(BurstFixed);
      default:   burst = 3;
    endcase
    size = chance(50) ? 6 : int'(rnd(7));
    if (chance(1)) size = 7;
    bytes = 64'd1 << size;
    addr  = WindowBase + rnd(32'(WindowPages * PageBytes));
    if (burst == int'(BurstWrap)) begin
      int lens[4] = '{1, 3, 7, 15};
      len = lens[rnd(4)];
      if (chance(3)) len = 2 + int'(rnd(12));
      if (!chance(3)) addr = (addr / bytes) * bytes;
    end else if (burst == int'(BurstIncr)) begin
      len = chance(40) ? int'(rnd(16)) : int'(rnd(256));
      if (chance(50)) addr = (addr / bytes) * bytes;
      offset = ((addr / bytes) * bytes) % PageBytes;
      if (offset + longint'(len + 1) * bytes > PageBytes && !chance(4)) begin
        len = int'((PageBytes - offset) / bytes) - 1;
      end
    end else begin
      len = chance(90) ? int'(rnd(16)) : int'(rnd(48));
      if (chance(50)) addr = (addr / bytes) * bytes;
    end
    return new_burst(write, id, addr, len, size, burst);
  endfunction

  function automatic void generate_one();
    burst_c b;
    bit write;
    write = chance(50);
    for (int t = 0; t < 4; t++) begin
      b = random_burst(write);
      if (b.err != RespOkay || fits(b)) begin
        commit(b);
        return;
      end
    end
  endfunction

  // master channels
  bit aw_fired = 1'b0;
  bit w_fired = 1'b0;
  bit ar_fired = 1'b0;
  bit force_valid = 1'b0;

  function automatic void drive_master();
    if (aw_fired) sub_req.aw_valid = 1'b0;
    if (w_fired) sub_req.w_valid = 1'b0;
    if (ar_fired) sub_req.ar_valid = 1'b0;
    aw_fired = 1'b0;
    w_fired  = 1'b0;
    ar_fired = 1'b0;
    if (!sub_req.aw_valid && aw_q.size() > 0 && (force_valid || chance(p_aw))) begin
      sub_req.aw_valid = 1'b1;
      sub_req.aw = '{
          id: SubIdBits'(aw_q[0].id),
          addr: AddrBits'(aw_q[0].addr),
          len: 8'(aw_q[0].len),
          size: 3'(aw_q[0].size),
          burst: 2'(aw_q[0].burst),
          lock: 1'(rnd(2)),
          cache: 4'(rnd(16)),
          prot: 3'(rnd(8)),
          qos: 4'(rnd(16))
      };
    end
    if (!sub_req.w_valid && w_q.size() > 0 && (force_valid || chance(p_w))) begin
      sub_req.w_valid = 1'b1;
      sub_req.w = '{data: w_q[0].data, strb: w_q[0].strb, last: w_q[0].last};
    end
    if (!sub_req.ar_valid && ar_q.size() > 0 && (force_valid || chance(p_ar))) begin
      sub_req.ar_valid = 1'b1;
      sub_req.ar = '{
          id: SubIdBits'(ar_q[0].id),
          addr: AddrBits'(ar_q[0].addr),
          len: 8'(ar_q[0].len),
          size: 3'(ar_q[0].size),
          burst: 2'(ar_q[0].burst),
          lock: 1'(rnd(2)),
          cache: 4'(rnd(16)),
          prot: 3'(rnd(8)),
          qos: 4'(rnd(16))
      };
    end
    sub_req.r_ready = chance(p_r_ready);
    sub_req.b_ready = chance(p_b_ready);
  endfunction

  // readout measurement
  bit measure = 1'b0;
  longint unsigned r_first = 0;
  longint unsigned r_last = 0;
  int r_beats = 0;
  longint unsigned w_first = 0;
  longint unsigned w_last = 0;
  int w_beats = 0;

  function automatic void check_master();
    burst_c b;
    if (sub_req.aw_valid && sub_rsp.aw_ready) begin
      aw_fired = 1'b1;
      aw_q[0].accepted = 1'b1;
      void'(aw_q.pop_front());
      last_progress = cycle;
    end
    if (sub_req.w_valid && sub_rsp.w_ready) begin
      w_fired = 1'b1;
      void'(w_q.pop_front());
      b = w_owner.pop_front();
      if (!b.accepted) fail("W beat taken before its AW");
      if (req_fence) fence_w_dropped++;
      b.done++;
      if (measure) begin
        if (w_beats == 0) w_first = cycle;
        w_last = cycle;
        w_beats++;
      end
      last_progress = cycle;
    end
    if (sub_req.ar_valid && sub_rsp.ar_ready) begin
      ar_fired = 1'b1;
      ar_q[0].accepted = 1'b1;
      void'(ar_q.pop_front());
      last_progress = cycle;
    end
    if (sub_rsp.r_valid && sub_req.r_ready) begin
      int id = int'(sub_rsp.r.id);
      if (exp_r[id].size() == 0) begin
        fail($sformatf("R beat for id %0d with no read outstanding", id));
      end else begin
        b = exp_r[id][0];
        if (((sub_rsp.r.data ^ b.exp_data[b.done]) & mask_bits(b.exp_mask[b.done])) != '0) begin
          fail($sformatf("R data of id %0d addr %h beat %0d differs", id, b.addr, b.done));
        end
        if (sub_rsp.r.resp != b.exp_resp[b.done]) begin
          fail($sformatf(
               "R resp of id %0d addr %h beat %0d is %0d, expected %0d",
               id,
               b.addr,
               b.done,
               sub_rsp.r.resp,
               b.exp_resp[b.done]
               ));
        end
        if (sub_rsp.r.last != (b.done == b.len)) begin
          fail($sformatf("RLAST of id %0d addr %h wrong on beat %0d", id, b.addr, b.done));
        end
        if (req_fence && sub_rsp.r.resp == RespSlverr) fence_r_error++;
        b.done++;
        if (b.done > b.len) begin
          void'(exp_r[id].pop_front());
          retire(b);
          if (req_fence) fence_r_bursts++;
        end
      end
      if (measure) begin
        if (r_beats == 0) r_first = cycle;
        r_last = cycle;
        r_beats++;
      end
      last_progress = cycle;
    end
    if (sub_rsp.b_valid && sub_req.b_ready) begin
      int id = int'(sub_rsp.b.id);
      if (exp_b[id].size() == 0) begin
        fail($sformatf("B for id %0d with no write outstanding", id));
      end else begin
        b = exp_b[id].pop_front();
        if (b.done != b.len + 1) fail("B before all W beats were sent");
        if (req_fence && sub_rsp.b.resp == RespSlverr) fence_b_error++;
        if (sub_rsp.b.resp != b.exp_b) begin
          fail($sformatf(
               "B resp of id %0d addr %h is %0d, expected %0d", id, b.addr, sub_rsp.b.resp, b.exp_b
               ));
        end
        retire(b);
      end
    end
    if (!req_fence) begin
      r_offer_prev = sub_rsp.r_valid && !sub_req.r_ready;
      r_offer_id = int'(sub_rsp.r.id);
      b_offer_prev = sub_rsp.b_valid && !sub_req.b_ready;
      b_offer_id = int'(sub_rsp.b.id);
    end
  endfunction

  function automatic logic [DataBits-1:0] mask_bits(logic [StrbBits-1:0] m);
    logic [DataBits-1:0] bits;
    for (int l = 0; l < StrbBits; l++) bits[l*8+:8] = {8{m[l]}};
    return bits;
  endfunction

  // tracker, virtual output queues and memory, as one model
  typedef struct {
    bit write;
    int port;
    int slot;
  } tag_t;

  class mem_op_c;
    bit write;
    int port;
    int tag;
    longint unsigned addr;
    int len;
    longint unsigned due;
    int next_beat;
    logic [1:0] resp;
    logic [DataBits-1:0] data[$];
    logic [StrbBits-1:0] strb[$];
  endclass

  bit tag_busy[Tags];
  tag_t tag_info[Tags];
  int tags_held = 0;
  w_beat_t wdat_q[Ports][$];
  mem_op_c pending_ops[$];
  mem_op_c read_ops[Ports][$];
  mem_op_c b_ops[Ports][$];
  logic [DataBits-1:0] mem_image[longint unsigned];
  int port_reads[Ports];
  int max_port_reads[Ports];

  function automatic longint unsigned global_beat(int port, longint unsigned local_addr);
    longint unsigned g;
    g = ((local_addr >> 12) << 14) | (longint'(port) << 12) | (local_addr & 64'hfff);
    return g / 64;
  endfunction

  function automatic logic [DataBits-1:0] mem_read(int port, longint unsigned local_beat);
    longint unsigned key;
    longint unsigned g;
    logic [DataBits-1:0] d;
    key = (longint'(port) << 40) | local_beat;
    if (mem_image.exists(key)) return mem_image[key];
    g = global_beat(port, local_beat * 64);
    for (int l = 0; l < StrbBits; l++) d[l*8+:8] = init_byte(g * 64 + l);
    return d;
  endfunction

  function automatic void mem_write(int port, longint unsigned local_beat,
                                    logic [DataBits-1:0] data, logic [StrbBits-1:0] strb);
    logic [DataBits-1:0] d;
    d = mem_read(port, local_beat);
    for (int l = 0; l < StrbBits; l++) if (strb[l]) d[l*8+:8] = data[l*8+:8];
    mem_image[(longint'(port)<<40)|local_beat] = d;
  endfunction

  function automatic int latency();
    return int'(lat_min + rnd(lat_max - lat_min + 1));
  endfunction

  function automatic void drive_memory();
    int freed_now[$];
    tag_gnt = 1'b0;
    tag_id = '0;
    rob_valid = '0;
    bresp_valid = '0;
    voq_ready = chance(p_voq_ready);
    wdat_ready = chance(p_wdat_ready);

    // memory execution
    for (int i = 0; i < pending_ops.size(); i++) begin
      mem_op_c op = pending_ops[i];
      if (op.due <= cycle) begin
        pending_ops.delete(i);
        i--;
        if (op.write) begin
          op.resp = RespOkay;
          for (int k = 0; k <= op.len; k++) begin
            longint unsigned local_beat = op.addr / 64 + longint'(k);
            if (poisoned(global_beat(op.port, local_beat * 64))) begin
              op.resp = RespSlverr;
            end else begin
              mem_write(op.port, local_beat, op.data[k], op.strb[k]);
            end
          end
          op.due = cycle + rnd(lat_max);
          b_ops[op.port].push_back(op);
        end else begin
          read_ops[op.port].push_back(op);
        end
      end
    end

    // read beats, interleaved across tags on every port
    for (int m = 0; m < Ports; m++) begin
      if (read_ops[m].size() > 0 && chance(p_beat)) begin
        int i = beats_in_order ? 0 : int'(rnd(read_ops[m].size()));
        mem_op_c op = read_ops[m][i];
        longint unsigned local_beat = op.addr / 64 + longint'(op.next_beat);
        rob_valid[m] = 1'b1;
        rob_slot[m]  = SlotBits'(tag_info[op.tag].slot);
        rob_beat[m]  = 4'(op.next_beat);
        rob_data[m]  = mem_read(m, local_beat);
        rob_resp[m]  = poisoned(global_beat(m, local_beat * 64)) ? RespSlverr : RespOkay;
        if (rob_resp[m] != RespOkay) rob_data[m] = rnd_data();
        op.next_beat++;
        if (op.next_beat > op.len) begin
          read_ops[m].delete(i);
          freed_now.push_back(op.tag);
          tag_busy[op.tag] = 1'b0;
          tags_held--;
          port_reads[m]--;
        end
      end
    end

    // write responses, out of order across tags
    for (int m = 0; m < Ports; m++) begin
      int ready[$];
      for (int i = 0; i < b_ops[m].size(); i++) if (b_ops[m][i].due <= cycle) ready.push_back(i);
      if (ready.size() > 0 && chance(p_bresp)) begin
        int i = ready[rnd(ready.size())];
        mem_op_c op = b_ops[m][i];
        b_ops[m].delete(i);
        bresp_valid[m] = 1'b1;
        bresp_tag[m]   = 6'(op.tag);
        bresp_resp[m]  = op.resp;
        freed_now.push_back(op.tag);
        tag_busy[op.tag] = 1'b0;
        tags_held--;
      end
    end

    // tag grant
    if (tag_req && tags_held < int'(tag_cap) && chance(p_grant)) begin
      int free[$];
      for (int t = 0; t < Tags; t++) if (!tag_busy[t]) free.push_back(t);
      if (free.size() > 0) begin
        int t = free[rnd(free.size())];
        // a tag released in this cycle goes out again at once
        if (freed_now.size() > 0 && chance(50)) t = freed_now[rnd(freed_now.size())];
        tag_gnt = 1'b1;
        tag_id = 6'(t);
        tag_busy[t] = 1'b1;
        tag_info[t] = '{write: tag_write, port: int'(tag_port), slot: int'(tag_slot)};
        tags_held++;
        if (!tag_write) begin
          for (int u = 0; u < Tags; u++) begin
            if (u != t && tag_busy[u] && !tag_info[u].write && tag_info[u].slot == int'(tag_slot))
              fail($sformatf("slot %0d requested while tag %0d holds it", tag_slot, u));
          end
        end
      end
    end
  endfunction

  function automatic void check_memory();
    if (wdat_valid && wdat_ready) begin
      wdat_q[wdat_port].push_back('{data: wdat.data, strb: wdat.strb, last: wdat.last});
    end
    if (voq_valid && voq_ready) begin
      mem_op_c op;
      int t = int'(voq_cmd.tag);
      op = new;
      op.write = voq_cmd.write;
      op.port = int'(voq_port);
      op.tag = t;
      op.addr = longint'(voq_cmd.addr);
      op.len = int'(voq_cmd.len);
      op.due = cycle + latency();
      op.next_beat = 0;
      if (voq_cmd.requester != ReqBits'(Requester)) fail("command of another requester");
      if (!tag_busy[t] || tag_info[t].write != voq_cmd.write || tag_info[t].port != op.port) begin
        fail($sformatf("command with tag %0d that was not granted for it", t));
      end
      if (voq_cmd.addr[5:0] != '0 || (op.addr % PageBytes) / 64 + longint'(op.len) >= 64) begin
        fail($sformatf("memory burst at %h len %0d not aligned or crossing 4 KiB", op.addr, op.len
             ));
      end
      if ((global_beat(op.port, op.addr) >> 6) >= longint'(sw_cfg.mem_top_pages)) begin
        fail("memory access at or above the memory top");
      end
      if (op.write) begin
        if (wdat_q[op.port].size() < op.len + 1) begin
          fail($sformatf("write command on port %0d before its %0d data beats", op.port, op.len + 1
               ));
        end else begin
          for (int k = 0; k <= op.len; k++) begin
            w_beat_t w = wdat_q[op.port].pop_front();
            if (w.last != (k == op.len)) fail("write data last flag out of place");
            op.data.push_back(w.data);
            op.strb.push_back(w.strb);
          end
        end
      end else begin
        port_reads[op.port]++;
        if (port_reads[op.port] > max_port_reads[op.port]) begin
          max_port_reads[op.port] = port_reads[op.port];
        end
      end
      pending_ops.push_back(op);
    end
  endfunction

  // every cycle: drive for the coming edge, then account for its handshakes
  // bytes of writes that may or may not reach the memory
  function automatic void forget_open_writes();
    foreach (open_writes[i]) begin
      burst_c b = open_writes[i];
      longint unsigned a;
      int lo;
      int hi;
      if (b.err == RespOkay) begin
        for (int n = 0; n <= b.len; n++) begin
          transfer(b.addr, b.len, b.size, b.burst, n, a, lo, hi);
          for (int l = lo; l <= hi; l++) unknown[(a/64)*64+l] = 1'b1;
        end
      end
    end
  endfunction

  function automatic void reset_models();
    forget_open_writes();
    open_writes.delete();
    aw_q.delete();
    ar_q.delete();
    w_q.delete();
    w_owner.delete();
    for (int i = 0; i < Ids; i++) begin
      exp_r[i].delete();
      exp_b[i].delete();
    end
    wr_count.delete();
    wr_owner.delete();
    rd_count.delete();
    outstanding = 0;
    for (int t = 0; t < Tags; t++) tag_busy[t] = 1'b0;
    tags_held = 0;
    for (int m = 0; m < Ports; m++) begin
      wdat_q[m].delete();
      read_ops[m].delete();
      b_ops[m].delete();
      port_reads[m] = 0;
    end
    pending_ops.delete();
    sub_req  = '0;
    aw_fired = 1'b0;
    w_fired  = 1'b0;
    ar_fired = 1'b0;
  endfunction

  // every cycle runs in the one process below, so the cycle code is built once: Verilator copies
  // a task into each call, and a copy at every call of step kept its build from finishing
  longint unsigned cycles_asked = 0;
  longint unsigned cycles_done = 0;

  task automatic step();
    cycles_asked++;
    wait (cycles_done == cycles_asked);
  endtask

  initial begin
    forever begin
      wait (cycles_asked != cycles_done);
      step_body();
      cycles_done++;
    end
  end

  task automatic step_body();
    @(negedge clk);
    cycle++;
    if (cycle > CycleLimit) $fatal(1, "cycle limit reached");
    if (outstanding > 0 && cycle - last_progress > StallLimit) begin
      $fatal(1, "no progress for %0d cycles with %0d bursts outstanding", StallLimit, outstanding);
    end
    if (!rst_n) begin
      if (sub_rsp.aw_ready || sub_rsp.ar_ready || sub_rsp.w_ready || sub_rsp.b_valid ||
          sub_rsp.r_valid || tag_req || voq_valid || wdat_valid) begin
        fail("a ready or valid output is high in reset");
      end
      return;
    end
    if (req_fence) begin
      fenced_cycle();
      return;
    end
    if (gen_enable && outstanding < max_outstanding && chance(gen_rate)) generate_one();
    drive_master();
    drive_memory();
    check_master();
    check_memory();
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic drain();
    longint unsigned start = cycle;
    while (outstanding > 0 || aw_q.size() > 0 || ar_q.size() > 0 || w_q.size() > 0) begin
      step();
    end
    // the memory side settles
    repeat (20) step();
    if (tags_held != 0) fail($sformatf("%0d tags still held after drain", tags_held));
    for (int m = 0; m < Ports; m++) begin
      if (wdat_q[m].size() != 0)
        fail($sformatf("%0d unused data beats on port %0d", wdat_q[m].size(), m));
    end
    if (pending_ops.size() != 0) fail("memory operations left after drain");
    $display("drained in %0d cycles", cycle - start);
  endtask

  // Fence model. Every burst accepted before the fence ends at the master with SLVERR and zero
  // data from its next beat on, except a beat or response already offered and not taken, which
  // keeps its payload. A wait of MEM_TIMEOUT cycles without a transfer retires what is left.
  function automatic int open_accepted();
    return outstanding - aw_q.size() - ar_q.size();
  endfunction

  function automatic void start_fence_model();
    fence_start = cycle;
    retired_model = 1'b0;
    idle_cycles = 0;
    forget_open_writes();
    for (int id = 0; id < Ids; id++) begin
      for (int i = 0; i < exp_r[id].size(); i++) begin
        burst_c b = exp_r[id][i];
        int first = b.done;
        if (!b.accepted) continue;
        if (i == 0 && r_offer_prev && r_offer_id == id) begin
          first++;
          fence_r_kept++;
        end
        for (int n = first; n <= b.len; n++) begin
          b.exp_resp[n] = RespSlverr;
          b.exp_data[n] = '0;
          b.exp_mask[n] = '1;
        end
      end
      for (int i = 0; i < exp_b[id].size(); i++) begin
        burst_c b = exp_b[id][i];
        if (!b.accepted) continue;
        if (i == 0 && b_offer_prev && b_offer_id == id) begin
          fence_b_kept++;
        end else begin
          b.exp_b = RespSlverr;
        end
      end
    end
  endfunction

  function automatic void fenced_cycle();
    int open_before;
    bit moved;
    bit quiet_expected;
    longint unsigned wait_limit;
    if (req_clear) begin
      drive_master();
      if (sub_rsp.aw_ready || sub_rsp.ar_ready || sub_rsp.w_ready || sub_rsp.b_valid ||
          sub_rsp.r_valid || tag_req || voq_valid || wdat_valid) begin
        fail("a ready or valid output is high while cleared");
      end
      check_master();
      return;
    end
    open_before = open_accepted();
    quiet_expected = (cycle > fence_start) && (open_before == 0 || retired_model);
    if (req_quiet != quiet_expected) begin
      fail($sformatf("quiet_o is %0d, expected %0d, with %0d bursts open%s", req_quiet,
                     quiet_expected, open_before, retired_model ? ", retired" : ""));
    end
    if (sub_rsp.aw_ready || sub_rsp.ar_ready || tag_req || voq_valid || wdat_valid) begin
      fail("a new burst or a memory request can be taken while fenced");
    end
    if ((open_before == 0 || retired_model) &&
        (sub_rsp.w_ready || sub_rsp.r_valid || sub_rsp.b_valid)) begin
      fail("a response or W ready after every burst has ended or was retired");
    end
    drive_master();
    fence_offers += int'(sub_req.aw_valid) + int'(sub_req.ar_valid) +
        int'(sub_req.w_valid && w_owner.size() > 0 && !w_owner[0].accepted);
    moved = (sub_rsp.r_valid && sub_req.r_ready) || (sub_rsp.b_valid && sub_req.b_ready) ||
        (sub_rsp.w_ready && sub_req.w_valid);
    check_master();
    wait_limit = (longint'(sw_cfg.mem_timeout) + 64'hf_ffff) & 64'hf_ffff;
    if (cycle == fence_start || moved) begin
      idle_cycles = 0;
    end else if (!retired_model && open_before > 0) begin
      if (longint'(idle_cycles) == wait_limit) retired_model = 1'b1;
      idle_cycles++;
    end
  endfunction

  function automatic bit reads_on_every_port();
    bit seen[Ports];
    bit write_open;
    foreach (seen[m]) seen[m] = 1'b0;
    for (int t = 0; t < Tags; t++) begin
      if (tag_busy[t] && !tag_info[t].write) seen[tag_info[t].port] = 1'b1;
    end
    write_open = 1'b0;
    foreach (open_writes[i]) if (open_writes[i].accepted) write_open = 1'b1;
    foreach (seen[m]) if (!seen[m]) return 1'b0;
    return write_open;
  endfunction

  // Fence in mid-traffic with the master behaving as mode says, wait for quiet_o, clear, then
  // offer an access in the first cycle after the clear. The environment stands for the tracker
  // and the crossbar, which drop everything of a cleared requester, so its models start again as
  // after a reset.
  //   0: the master takes every response at random rates
  //   1: R ready held low
  //   2: B ready held low
  //   3: no further W beat
  //   4: MEM_TIMEOUT 0 and both ready signals held low for 3000 cycles, then released
  task automatic pulse_fence(int mode);
    burst_c b;
    int waited;
    bit retired_seen;
    @(negedge clk);
    cycle++;
    req_fence = 1'b1;
    #1;
    start_fence_model();
    if (req_quiet) fail("quiet in the first fence cycle");
    case (mode)
      1: p_r_ready = 0;
      2: p_b_ready = 0;
      3: p_w = 0;
      4: begin
        p_r_ready = 0;
        p_b_ready = 0;
      end
      default: ;
    endcase
    // responses and a grant that the fenced bridge must ignore
    if (chance(50)) begin
      rob_valid = '1;
      bresp_valid = '1;
      tag_gnt = 1'b1;
    end
    fenced_cycle();
    waited = 0;
    while (!req_quiet) begin
      step();
      waited++;
      if (mode == 4 && waited == 3000) begin
        p_r_ready = 50;
        p_b_ready = 50;
      end
      if (waited > 20_000) $fatal(1, "quiet_o did not rise after the fence");
    end
    retired_seen = retired_model;
    if (retired_seen) fence_retired[mode]++;
    else fence_drained[mode]++;
    $display("fence %0d, mode %0d: quiet after %0d cycles, %0d bursts %s", fence_rounds, mode,
             waited + 1, open_accepted(), retired_seen ? "retired" : "left");
    repeat (rnd(6)) step();
    req_clear = 1'b1;
    repeat (1 + rnd(4)) step();
    @(negedge clk);
    cycle++;
    req_clear = 1'b0;
    req_fence = 1'b0;
    fence_rounds++;
    reset_models();
    rob_valid = '0;
    bresp_valid = '0;
    tag_gnt = 1'b0;
    r_offer_prev = 1'b0;
    b_offer_prev = 1'b0;
    b = new_burst(1'b1, 5, WindowBase + 64'h80, 3, 6, int'(BurstIncr));
    b.first_after_reset = 1'b1;
    commit(b);
    b = new_burst(1'b0, 6, WindowBase + 64'h2000, 7, 6, int'(BurstIncr));
    b.first_after_reset = 1'b1;
    commit(b);
    force_valid = 1'b1;
    drive_master();
    drive_memory();
    if (sub_rsp.aw_ready || sub_rsp.ar_ready || sub_rsp.w_ready || sub_rsp.r_valid ||
        sub_rsp.b_valid || tag_req || voq_valid || wdat_valid) begin
      fail("a ready or valid output is high in the first cycle after the clear");
    end
    check_master();
    check_memory();
    force_valid = 1'b0;
  endtask

  task automatic fence_phase(int cycles, int mode);
    int waited;
    p_aw = 30 + rnd(70);
    p_w = 30 + rnd(70);
    p_ar = 30 + rnd(70);
    p_r_ready = 30 + rnd(70);
    p_b_ready = 30 + rnd(70);
    p_grant = 20 + rnd(80);
    p_voq_ready = 30 + rnd(70);
    p_wdat_ready = 30 + rnd(70);
    p_beat = 30 + rnd(70);
    p_bresp = 30 + rnd(70);
    lat_min = 1 + rnd(10);
    lat_max = lat_min + rnd(120);
    tag_cap = MaxTags;
    max_outstanding = 16 + rnd(112);
    case (mode)
      0: sw_cfg.mem_timeout = 20'(200 + rnd(400));
      4: sw_cfg.mem_timeout = '0;
      default: sw_cfg.mem_timeout = 20'(1 + rnd(chance(50) ? 8 : 200));
    endcase
    gen_enable = 1'b1;
    run(100 + int'(rnd(cycles)));
    // fence with reads open on every memory port and a write open, when that comes soon
    waited = 0;
    while (!reads_on_every_port() && waited < 4000) begin
      step();
      waited++;
    end
    if (reads_on_every_port()) fence_all_ports++;
    // and sometimes in a cycle after a response was offered and not taken
    waited = 0;
    while (fence_rounds % 3 != 0 && !(fence_rounds % 3 == 1 ? r_offer_prev : b_offer_prev) &&
           waited < 400) begin
      step();
      waited++;
    end
    pulse_fence(mode);
    p_r_ready = 30 + rnd(70);
    p_b_ready = 30 + rnd(70);
    p_w = 30 + rnd(70);
    sw_cfg.mem_timeout = '0;
    run(cycles / 2);
    gen_enable = 1'b0;
    drain();
  endtask

  task automatic pulse_reset(bit first_access);
    burst_c b;
    rst_n = 1'b0;
    reset_models();
    rob_valid = '0;
    bresp_valid = '0;
    tag_gnt = 1'b0;
    repeat (3) step();
    @(negedge clk);
    cycle++;
    rst_n = 1'b1;
    if (first_access) begin
      // a read and a write offered in the first cycle after reset
      b = new_burst(1'b1, 5, WindowBase + 64'h40, 3, 6, int'(BurstIncr));
      b.first_after_reset = 1'b1;
      commit(b);
      b = new_burst(1'b0, 6, WindowBase + 64'h1000, 7, 6, int'(BurstIncr));
      b.first_after_reset = 1'b1;
      commit(b);
      force_valid = 1'b1;
    end
    drive_master();
    drive_memory();
    check_master();
    check_memory();
    force_valid = 1'b0;
  endtask

  // phases
  task automatic random_phase(int cycles, bit reset_inside);
    p_aw = 30 + rnd(70);
    p_w = 30 + rnd(70);
    p_ar = 30 + rnd(70);
    p_r_ready = 30 + rnd(70);
    p_b_ready = 30 + rnd(70);
    p_grant = 20 + rnd(80);
    p_voq_ready = 30 + rnd(70);
    p_wdat_ready = 30 + rnd(70);
    p_beat = 30 + rnd(70);
    p_bresp = 30 + rnd(70);
    lat_min = 1 + rnd(10);
    lat_max = lat_min + rnd(120);
    tag_cap = chance(30) ? 1 + rnd(MaxTags) : MaxTags;
    max_outstanding = 8 + rnd(120);
    gen_enable = 1'b1;
    if (reset_inside) begin
      // reset in mid-traffic, then an access in the first cycle after it
      run(int'(rnd(cycles)));
      pulse_reset(1'b1);
      run(cycles / 2);
    end else begin
      run(cycles);
    end
    gen_enable = 1'b0;
    drain();
  endtask

  task automatic same_id_phase(int rounds);
    p_aw = 90;
    p_w = 90;
    p_ar = 90;
    p_r_ready = 80;
    p_b_ready = 80;
    p_grant = 80;
    p_voq_ready = 90;
    p_wdat_ready = 90;
    p_beat = 90;
    p_bresp = 90;
    lat_min = 1;
    lat_max = 150;
    tag_cap = MaxTags;
    for (int r = 0; r < rounds; r++) begin
      int id = int'(rnd(Ids));
      longint unsigned page = WindowBase + longint'(rnd(14)) * PageBytes;
      longint unsigned target = page + longint'(4 + rnd(52)) * 64;
      int writes = 3 + int'(rnd(6));
      for (int k = 0; k < writes; k++) begin
        burst_c b;
        case (rnd(
            3
        ))
          0:
          b = new_burst(1'b1, id, target - longint'(rnd(4)) * 64, int'(rnd(4)) + 3, 6,
                        int'(BurstIncr));
          1:
          b = new_burst(1'b1, id, target + rnd(64), int'(rnd(8)), int'(rnd(3)), int'(BurstFixed));
          default: b = new_burst(1'b1, id, target + rnd(16), int'(rnd(16)), 2, int'(BurstIncr));
        endcase
        if (!fits(b)) fail("same-id write refused by the generator");
        commit(b);
      end
      drain();
      begin
        burst_c b = new_burst(1'b0, id, target - 4 * 64, 7, 6, int'(BurstIncr));
        commit(b);
        drain();
      end
      tally("same_id_round");
    end
  endtask

  task automatic readout_phase();
    p_aw = 100;
    p_w = 100;
    p_ar = 100;
    p_r_ready = 100;
    p_b_ready = 100;
    p_grant = 100;
    p_voq_ready = 100;
    p_wdat_ready = 100;
    p_beat = 100;
    p_bresp = 100;
    lat_min = ReadoutLatency;
    lat_max = ReadoutLatency;
    tag_cap = MaxTags;
    beats_in_order = 1'b1;
    for (int m = 0; m < Ports; m++) max_port_reads[m] = 0;
    for (int k = 0; k < ReadoutBursts; k++) begin
      longint unsigned addr;
      addr = ReadoutBase + longint'(k / 4) * 4 * PageBytes + longint'(ReadoutPort) * PageBytes +
          longint'(k % 4) * 1024;
      commit(new_burst(1'b0, 3, addr, 15, 6, int'(BurstIncr)));
    end
    measure = 1'b1;
    r_beats = 0;
    drain();
    measure = 1'b0;
    beats_in_order = 1'b0;
    begin
      real rate = real'(r_beats) / real'(r_last - r_first + 1);
      $display(
          "readout: %0d bursts of 16 beats on port %0d, %0d read bursts outstanding at most, %0.4f beats per cycle (make test)",
          ReadoutBursts, ReadoutPort, max_port_reads[ReadoutPort], rate);
      if (max_port_reads[ReadoutPort] != Slots) begin
        fail($sformatf(
             "readout reached %0d outstanding read bursts, not %0d",
             max_port_reads[ReadoutPort],
             Slots
             ));
      end
      // full read rate is one beat per cycle, checked to within 1%
      if (rate < 0.99) fail("readout below the full read rate");
    end
  endtask

  task automatic write_stream_phase();
    p_aw = 100;
    p_w = 100;
    p_ar = 100;
    p_r_ready = 100;
    p_b_ready = 100;
    p_grant = 100;
    p_voq_ready = 100;
    p_wdat_ready = 100;
    p_beat = 100;
    p_bresp = 100;
    lat_min = ReadoutLatency / 2;
    lat_max = ReadoutLatency / 2;
    tag_cap = MaxTags;
    for (int k = 0; k < ReadoutBursts; k++) begin
      commit(new_burst(1'b1, 9, ReadoutBase + longint'(k) * 1024, 15, 6, int'(BurstIncr)));
    end
    measure = 1'b1;
    w_beats = 0;
    drain();
    measure = 1'b0;
    begin
      real rate = real'(w_beats) / real'(w_last - w_first + 1);
      $display(
          "write stream: %0d bursts of 16 beats over all ports, %0.4f W beats per cycle (make test)",
          ReadoutBursts, rate);
      if (rate < 0.99) fail("write stream below one beat per cycle");
    end
  endtask

  initial begin
    req_fence = '0;
    req_clear = '0;
  end

  initial begin
    // a falling edge of the reset, whatever state the design starts in
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = $get_initial_random_seed();
    rng_q = 64'h2545_f491_4f6c_dd1d ^ (longint'(seed) * 64'h9e37_79b9);
    if (rng_q == 0) rng_q = 1;
    sw_cfg = '0;
    sw_cfg.mem_top_pages = 29'(WindowBase / PageBytes + WindowPages - 2);
    for (int i = 0; i < 40; i++) begin
      poison[WindowBase/64+rnd(32'(WindowPages*PageBytes/64))] = 1'b1;
    end
    sub_req = '0;
    tag_gnt = 1'b0;
    tag_id = '0;
    rob_valid = '0;
    rob_slot = '0;
    rob_beat = '0;
    rob_data = '0;
    rob_resp = '0;
    bresp_valid = '0;
    bresp_tag = '0;
    bresp_resp = '0;
    voq_ready = 1'b0;
    wdat_ready = 1'b0;
    run(5);
    pulse_reset(1'b1);

    for (int p = 0; p < 6; p++) random_phase(3000, p == 2 || p == 4);
    same_id_phase(12);
    random_phase(2000, 1'b1);
    for (int p = 0; p < 20; p++) fence_phase(2000, p % 5);
    $display("fence: %0d fences, %0d with reads open on every port, %0d R beats with SLVERR ending %0d bursts, %0d R beats and %0d B kept, %0d B with SLVERR, %0d W beats dropped, %0d addresses and early W beats refused",
             fence_rounds, fence_all_ports, fence_r_error, fence_r_bursts, fence_r_kept,
             fence_b_kept, fence_b_error, fence_w_dropped, fence_offers);
    for (int m = 0; m < 5; m++) begin
      $display("fence mode %0d: %0d drained, %0d retired", m, fence_drained[m], fence_retired[m]);
    end
    if (fence_all_ports == 0) fail("no fence came with reads open on every memory port");
    if (fence_r_error == 0 || fence_r_bursts == 0 || fence_b_error == 0 || fence_w_dropped == 0) begin
      fail("a kind of fenced completion never happened");
    end
    if (fence_retired[1] == 0) fail("no fence retired reads held by R ready");
    // a willing master is never kept waiting as long as the bound
    if (fence_retired[0] + fence_retired[4] != 0) fail("a fence with a willing master retired bursts");
    if (fence_r_kept == 0 || fence_b_kept == 0) fail("no fence came with a response on offer");
    if (fence_retired[2] + fence_retired[3] == 0) fail("no fence retired writes");
    if (fence_offers == 0) fail("nothing was offered to the fenced bridge");

    readout_phase();
    write_stream_phase();

    foreach (cov_kind[k]) $display("covered %s: %0d", k, cov_kind[k]);
    begin
      string need[$];
      need = '{
          "rd_incr",
          "rd_incr_narrow",
          "rd_incr_narrow_unaligned",
          "rd_wrap",
          "rd_wrap_narrow",
          "rd_fixed",
          "rd_fixed_narrow",
          "rd_slverr_local",
          "rd_decerr",
          "wr_incr",
          "wr_incr_narrow",
          "wr_incr_narrow_unaligned",
          "wr_wrap",
          "wr_wrap_narrow",
          "wr_fixed",
          "wr_fixed_narrow",
          "wr_slverr_local",
          "wr_decerr",
          "rd_first_after_reset",
          "wr_first_after_reset",
          "same_id_round"
      };
      foreach (need[i]) if (!cov_kind.exists(need[i])) fail({"never exercised: ", need[i]});
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED crn_req_br seed=%0d", seed);
    $finish;
  end

endmodule
