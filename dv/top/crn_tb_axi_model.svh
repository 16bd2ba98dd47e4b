// host and engine manager
class axi_manager;
  int requester;


  typedef struct {
    bit write;
    int id;
    longint unsigned addr;
    int len;
    int size;
    logic [1:0] burst;
    longint unsigned lo;
    longint unsigned hi;
    int beat;
    int serial;
    longint unsigned issued;
    longint unsigned accepted;
    longint unsigned first_data;
    bit w_done;
    bit full_strb;
    logic [1:0] resp;
    int slverr_from;
  } cmd_t;

  // knobs
  bit rand_on = 0;
  longint rand_budget = 0;
  longint unsigned region_base = 0;
  longint unsigned region_size = 0;
  int id_min = 0;
  int id_max = 63;
  int write_pct = 50;
  bit allow_fixed = 1;
  bit allow_wrap = 1;
  bit allow_narrow = 1;
  bit allow_unaligned = 1;
  int max_len = 63;
  int fixed_len = -1;
  bit sequential = 0;
  // keep reads and writes pending on both channels, so neither waits behind the other
  bit saturate = 0;
  // with saturate, send each burst to the port where the fewest bursts of its direction are in
  // flight, so that a port that drains faster is given more of them, and keep at most port_limit
  // of them on each port (0 for no limit)
  bit fill_ports = 0;
  int port_limit = 0;
  longint unsigned next_page = 0;
  longint unsigned next_write_page = 0;
  longint unsigned port_beats[4] = '{0, 0, 0, 0};
  int max_rd = 32;
  int max_wr = 32;
  int aw_valid_pct = 100;
  int w_valid_pct = 90;
  int ar_valid_pct = 100;
  int b_ready_pct = 90;
  int r_ready_pct = 90;
  longint unsigned mem_top_pages = 64'h1000_0000;
  bit expect_slverr = 0;
  bit check_data = 1;

  // statistics
  longint unsigned rd_beats = 0;
  longint unsigned wr_beats = 0;
  longint unsigned rd_bursts_done = 0;
  longint unsigned wr_bursts_done = 0;
  longint unsigned rd_latency_sum = 0;
  longint unsigned lines_checked = 0;
  longint unsigned lines_unknown = 0;
  int rd_outstanding = 0;
  int wr_outstanding = 0;
  int max_rd_seen = 0;
  int stalled_by_hazard = 0;
  longint unsigned held_back = 0;

  // faults, containment and device reset
  bit contain_check = 0;
  bit in_reset = 0;
  int port_resets = 0;
  int lost_at_reset = 0;
  longint unsigned reset_start = 0;
  longint unsigned reset_end = 0;
  longint unsigned slverr_bursts = 0;
  longint unsigned bad_serial = 0;
  longint unsigned bad_cycle = 0;
  longint unsigned issue_at = 0;
  bit bad_set = 0;
  bit bad_write = 0;
  longint unsigned bad_addr = 0;

  typedef struct {
    int serial;
    bit write;
    longint unsigned burst_lo;
    longint unsigned burst_hi;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned issued;
    longint unsigned accepted;
    longint unsigned at;
    logic [1:0] resp;
  } contain_seen_t;
  contain_seen_t contain_seen[$];

  cmd_t aw_pend[$];
  cmd_t ar_pend[$];
  cmd_t w_q[$];
  cmd_t wr_out[$];
  cmd_t rd_out[$];
  int serial = 0;

  crn_sub_req_t req_q;
  crn_sub_rsp_t rsp_q;
  crn_sub_req_t req_hs;

  function longint unsigned beat_addr(cmd_t c, int n);
    longint unsigned nb = 64'd1 << c.size;
    longint unsigned aligned = (c.addr / nb) * nb;
    longint unsigned total;
    longint unsigned lower;
    longint unsigned a;
    case (c.burst)
      BurstFixed: return c.addr;
      BurstWrap: begin
        total = nb * longint'(c.len + 1);
        lower = (c.addr / total) * total;
        a = c.addr + longint'(n) * nb;
        if (a >= lower + total) a -= total;
        return a;
      end
      default: return n == 0 ? c.addr : aligned + longint'(n) * nb;
    endcase
  endfunction

  function logic [63:0] lanes(cmd_t c, int n);
    longint unsigned a = beat_addr(c, n);
    longint unsigned nb = 64'd1 << c.size;
    int first = int'(a % 64);
    int last = int'(((a / nb) * nb) % 64 + nb - 1);
    logic [63:0] m = '0;
    for (int i = first; i <= last; i++) m[i] = 1'b1;
    return m;
  endfunction

  function logic [511:0] beat_data(cmd_t c, int n);
    logic [511:0] d;
    for (int w = 0; w < 8; w++)
    d[64*w+:64] = crn_model_hash(longint'(requester) << 40 | longint'(c.serial), n * 8 + w);
    return d;
  endfunction

  function logic [63:0] beat_strb(cmd_t c, int n);
    logic [63:0] m = lanes(c, n);
    if (c.full_strb) return m;
    return m & crn_model_hash(longint'(requester) << 40 | longint'(c.serial), 1000 + n);
  endfunction

  function void set_range(ref cmd_t c);
    longint unsigned nb = 64'd1 << c.size;
    longint unsigned total = nb * longint'(c.len + 1);
    case (c.burst)
      BurstFixed: begin
        c.lo = c.addr;
        c.hi = (c.addr / nb) * nb + nb;
      end
      BurstWrap: begin
        c.lo = (c.addr / total) * total;
        c.hi = c.lo + total;
      end
      default: begin
        c.lo = c.addr;
        c.hi = (c.addr / nb) * nb + total;
      end
    endcase
  endfunction

  function void push_cmd(bit write, int id, longint unsigned addr, int len, int size,
                         logic [1:0] burst, bit full_strb = 1, int resp = -1,
                         int slverr_from = -1);
    cmd_t c;
    c.write = write;
    c.id = id;
    c.addr = addr;
    c.len = len;
    c.size = size;
    c.burst = burst;
    c.beat = 0;
    c.serial = serial++;
    c.issued = 0;
    c.accepted = 0;
    c.first_data = 0;
    c.w_done = 0;
    c.full_strb = full_strb;
    c.resp = (addr >> 12) >= mem_top_pages ? RespDecerr : (expect_slverr ? RespSlverr : RespOkay);
    if (c.resp == RespOkay && mem_error_pages.exists(addr >> 12)) c.resp = mem_error_pages[addr>>12];
    if (resp >= 0) c.resp = 2'(resp);
    c.slverr_from = slverr_from;
    set_range(c);
    if (write) aw_pend.push_back(c);
    else ar_pend.push_back(c);
  endfunction

  function int port_of(longint unsigned addr);
    return int'((addr >> 12) % 4);
  endfunction

  // bursts queued or outstanding per port
  function void in_flight(bit write, output int count[4]);
    count = '{0, 0, 0, 0};
    if (write) begin
      foreach (aw_pend[i]) count[port_of(aw_pend[i].addr)]++;
      foreach (wr_out[i]) count[port_of(wr_out[i].addr)]++;
    end else begin
      foreach (ar_pend[i]) count[port_of(ar_pend[i].addr)]++;
      foreach (rd_out[i]) count[port_of(rd_out[i].addr)]++;
    end
  endfunction

  // the fewest beats so far break a tie
  function int emptiest_port(bit write);
    int count[4];
    int port = 0;
    in_flight(write, count);
    for (int p = 1; p < 4; p++)
    if (count[p] < count[port] || (count[p] == count[port] && port_beats[p] < port_beats[port]))
      port = p;
    return port;
  endfunction

  function bit port_room(bit write);
    int count[4];
    if (!fill_ports || port_limit == 0) return 1;
    in_flight(write, count);
    return count[emptiest_port(write)] < port_limit;
  endfunction

  // one random burst inside the region, legal for axi4
  function void random_cmd(int write_choice = -1);
    bit write = write_choice < 0 ? $urandom_range(99) < write_pct : write_choice != 0;
    int size = allow_narrow ? $urandom_range(6, 0) : 6;
    longint unsigned nb = 64'd1 << size;
    int kind = $urandom_range(9);
    logic [1:0] burst = BurstIncr;
    int len;
    longint unsigned addr;
    longint unsigned room;
    int port = 0;
    if (kind == 0 && allow_fixed) burst = BurstFixed;
    if (kind == 1 && allow_wrap) burst = BurstWrap;
    addr = region_base + ({$urandom, $urandom} % region_size);
    // one burst per page in turn, so bursts in flight never overlap and none waits on another
    if (sequential && !saturate) begin
      addr = region_base + (next_page * 4096) % region_size + longint'($urandom_range(3)) * 1024;
      next_page++;
    end
    // Reads and writes walk halves of their own, and each burst goes to the next page of the
    // port with the fewest beats so far. Page after page in turn would let the random lengths
    // pile more beats on one port than on another, and the requester could then not use the
    // others' leftover bandwidth.
    if (sequential && saturate) begin
      longint unsigned page = write ? next_write_page : next_page;
      if (fill_ports) port = emptiest_port(write);
      else for (int p = 1; p < 4; p++) if (port_beats[p] < port_beats[port]) port = p;
      page += longint'((port - int'(page % 4) + 4) % 4);
      addr = region_base + (write ? region_size / 2 : 0) + (page * 4096) % (region_size / 2) +
          longint'($urandom_range(3)) * 1024;
      if (write) next_write_page = page + 1;
      else next_page = page + 1;
    end
    if (!allow_unaligned || burst == BurstWrap) addr = (addr / nb) * nb;
    if ($urandom_range(3) == 0) addr = (addr / 64) * 64;
    case (burst)
      BurstWrap: begin
        int choice = $urandom_range(3);
        len = (2 << choice) - 1;
      end
      BurstFixed: len = $urandom_range(15);
      default: begin
        len = $urandom_range(max_len);
        if ($urandom_range(3) == 0) len = $urandom_range(3);
        if (fixed_len >= 0) len = fixed_len;
        room = (4096 - ((addr / nb) * nb) % 4096) / nb;
        if (longint'(len + 1) > room) len = int'(room) - 1;
      end
    endcase
    if (len > 255) len = 255;
    if (sequential && saturate) port_beats[port] += longint'(len + 1);
    push_cmd(write, $urandom_range(id_max, id_min), addr, len, size, burst, $urandom_range(9) < 7);
  endfunction

  function bit overlaps(cmd_t a, cmd_t b);
    return a.lo < b.hi && b.lo < a.hi;
  endfunction

  function bit hazard(cmd_t c);
    foreach (wr_out[i]) if (overlaps(c, wr_out[i]) && (!c.write || wr_out[i].id != c.id)) return 1;
    if (c.write) foreach (rd_out[i]) if (overlaps(c, rd_out[i])) return 1;
    return 0;
  endfunction

  function bit idle();
    return aw_pend.size() == 0 && ar_pend.size() == 0 && w_q.size() == 0 && wr_out.size() == 0 &&
          rd_out.size() == 0 && !(rand_on && rand_budget != 0);
  endfunction

  // a burst that breaks an axi4 rule at its address handshake: rule 1 crosses 4 KiB, rule 5 uses
  // burst type 3
  function void push_bad(bit write, int id, int rule);
    longint unsigned addr = region_base + 64'h7f_ffc0;
    logic [1:0] burst = rule == 5 ? 2'b11 : BurstIncr;
    if (rule == 5) addr = region_base + 64'h100;
    push_cmd(write, id, addr, 3, 6, burst, 1, RespSlverr);
    bad_serial = longint'(serial - 1);
    bad_addr = addr;
    bad_write = write;
    bad_set = 1;
    bad_cycle = 0;
  endfunction

  // responses checked against the containment model once the break cycles are known
  function void contain_note(cmd_t c, longint unsigned lo, longint unsigned hi, logic [1:0] resp);
    contain_seen_t n;
    n.serial = c.serial;
    n.write = c.write;
    n.burst_lo = c.lo;
    n.burst_hi = c.hi;
    n.lo = lo;
    n.hi = hi;
    n.issued = c.issued;
    n.accepted = c.accepted;
    n.at = cycle;
    n.resp = resp;
    contain_seen.push_back(n);
  endfunction

  function void stale_write(cmd_t c);
    for (longint unsigned a = c.lo / 64 * 64; a < c.hi; a += 64)
    crn_ref_stale(crn_ref_port(a), crn_ref_local(a));
  endfunction

  function void device_reset(bit low);
    if (low && !in_reset) begin
      port_resets++;
      reset_start = cycle;
      lost_at_reset += wr_out.size() + rd_out.size() + w_q.size();
      foreach (wr_out[i]) stale_write(wr_out[i]);
      reset();
      rand_budget = 0;
    end
    if (!low && in_reset) reset_end = cycle;
    in_reset = low;
  endfunction

  function void apply_write(cmd_t c);
    for (int n = 0; n <= c.len; n++)
    crn_ref_write(longint'(beat_addr(c, n) / 64 * 64), beat_data(c, n), beat_strb(c, n));
  endfunction

  function void check_read_beat(cmd_t c, int n, crn_sub_r_t r);
    logic [511:0] exp;
    logic [63:0] known;
    logic [63:0] m = lanes(c, n);
    longint unsigned a = beat_addr(c, n);
    // a read cut short by containment gets SLVERR from beat slverr_from on
    if (c.slverr_from >= 0 && n >= c.slverr_from) c.resp = RespSlverr;
    if (contain_check) begin
      contain_note(c, a / 64 * 64, a / 64 * 64 + 64, r.resp);
      if (r.resp == RespSlverr) slverr_bursts += n == c.len;
      if (c.resp != RespDecerr) c.resp = r.resp == RespSlverr ? RespSlverr : RespOkay;
    end
    tb_check(r.resp == c.resp, $sformatf(
             "req %0d read id %0d at %h beat %0d resp %0d, expected %0d",
             requester,
             c.id,
             c.addr,
             n,
             r.resp,
             c.resp
             ));
    tb_check(r.last == (n == c.len), $sformatf(
             "req %0d read id %0d at %h RLAST %0d on beat %0d of %0d",
             requester,
             c.id,
             c.addr,
             r.last,
             n,
             c.len + 1
             ));
    if (c.resp != RespOkay || !check_data) return;
    crn_ref_read(longint'(a / 64 * 64), exp, known);
    if ((m & known) != m) lines_unknown++;
    m &= known;
    lines_checked++;
    for (int b = 0; b < 64; b++)
    if (m[b] && r.data[8*b+:8] !== exp[8*b+:8]) begin
      tb_fail($sformatf(
              "req %0d read id %0d burst %0d at %h beat %0d (address %h) byte %0d: %h, expected %h",
              requester,
              c.id,
              c.burst,
              c.addr,
              n,
              a,
              b,
              r.data[8*b+:8],
              exp[8*b+:8]
              ));
      return;
    end
  endfunction

  function new(int index);
    requester = index;
  endfunction

  function void reset();
    req_q  = '0;
    req_hs = '0;
    rsp_q  = '0;
    w_q.delete();
    wr_out.delete();
    rd_out.delete();
    rd_outstanding = 0;
    wr_outstanding = 0;
  endfunction

  function void step(input crn_sub_rsp_t rsp_i, output crn_sub_req_t req_o);
    crn_sub_req_t next = req_q;

    // subordinate must hold valid and payload until ready
    if (rsp_q.b_valid && !req_hs.b_ready)
      tb_check(rsp_i.b_valid && rsp_i.b == rsp_q.b, $sformatf(
               "req %0d B changed before ready", requester));
    if (rsp_q.r_valid && !req_hs.r_ready)
      tb_check(rsp_i.r_valid && rsp_i.r == rsp_q.r, $sformatf(
               "req %0d R changed before ready", requester));

    // handshakes of the cycle just ended
    // a burst refused by the switch, or kept back because the switch holds the most allowed
    if ((req_q.ar_valid && !rsp_i.ar_ready) || (req_q.aw_valid && !rsp_i.aw_ready) ||
        (ar_pend.size() > 0 && rd_outstanding >= max_rd) ||
        (aw_pend.size() > 0 && wr_outstanding >= max_wr))
      held_back++;
    if (req_q.aw_valid && rsp_i.aw_ready) begin
      next.aw_valid = 1'b0;
      if (wr_out.size() > 0) wr_out[$].accepted = cycle;
    end
    if (bad_set && bad_cycle == 0 && (bad_write ? req_q.aw_valid && rsp_i.aw_ready && req_q.aw.addr == AddrBits'(bad_addr) :
        req_q.ar_valid && rsp_i.ar_ready && req_q.ar.addr == AddrBits'(bad_addr)))
      bad_cycle = cycle;
    if (req_q.ar_valid && rsp_i.ar_ready) begin
      next.ar_valid = 1'b0;
      if (rd_out.size() > 0) rd_out[$].accepted = cycle;
    end
    if (req_q.w_valid && rsp_i.w_ready) begin
      next.w_valid = 1'b0;
      wr_beats++;
      w_q[0].beat++;
      if (w_q[0].beat > w_q[0].len) begin
        foreach (wr_out[i])
        if (wr_out[i].serial == w_q[0].serial) begin
          wr_out[i].w_done = 1;
          break;
        end
        void'(w_q.pop_front());
      end
    end
    if (rsp_i.b_valid && req_q.b_ready) begin
      int found = -1;
      foreach (wr_out[i])
      if (wr_out[i].id == rsp_i.b.id) begin
        found = i;
        break;
      end
      if (found < 0) begin
        tb_fail($sformatf("req %0d B with id %0d and no write outstanding", requester, rsp_i.b.id));
      end else begin
        cmd_t c = wr_out[found];
        if (contain_check) begin
          contain_note(c, c.lo, c.hi, rsp_i.b.resp);
          if (rsp_i.b.resp == RespSlverr) slverr_bursts++;
          if (c.resp != RespDecerr) c.resp = rsp_i.b.resp == RespSlverr ? RespSlverr : RespOkay;
          // a write cut short by containment leaves its lines unknown
          if (c.resp != RespOkay) stale_write(c);
        end
        tb_check(c.w_done, $sformatf("req %0d B id %0d before the last write beat", requester, c.id
                 ));
        tb_check(rsp_i.b.resp == c.resp, $sformatf(
                 "req %0d write id %0d at %h resp %0d, expected %0d",
                 requester,
                 c.id,
                 c.addr,
                 rsp_i.b.resp,
                 c.resp
                 ));
        if (c.resp == RespOkay) apply_write(c);
        wr_out.delete(found);
        wr_outstanding--;
        wr_bursts_done++;
      end
    end
    if (rsp_i.r_valid && req_q.r_ready) begin
      int found = -1;
      foreach (rd_out[i])
      if (rd_out[i].id == rsp_i.r.id) begin
        found = i;
        break;
      end
      if (found < 0) begin
        tb_fail($sformatf("req %0d R with id %0d and no read outstanding", requester, rsp_i.r.id));
      end else begin
        if (rd_out[found].beat == 0) rd_latency_sum += cycle - rd_out[found].issued;
        check_read_beat(rd_out[found], rd_out[found].beat, rsp_i.r);
        rd_beats++;
        rd_out[found].beat++;
        if (rd_out[found].beat > rd_out[found].len || rsp_i.r.last) begin
          rd_out.delete(found);
          rd_outstanding--;
          rd_bursts_done++;
        end
      end
    end

    // random stimulus
    if (rand_on && saturate) begin
      if (rand_budget != 0 && ar_pend.size() < 4 && port_room(0)) begin
        random_cmd(0);
        if (rand_budget > 0) rand_budget--;
      end
      if (rand_budget != 0 && aw_pend.size() < 4 && port_room(1)) begin
        random_cmd(1);
        if (rand_budget > 0) rand_budget--;
      end
    end else if (rand_on && rand_budget != 0 && aw_pend.size() + ar_pend.size() < 4) begin
      random_cmd();
      if (rand_budget > 0) rand_budget--;
    end

    // issue in order per channel, holding a burst that overlaps one in flight
    if (!next.aw_valid && aw_pend.size() > 0 && wr_outstanding < max_wr && cycle >= issue_at &&
        $urandom_range(
            99
        ) < aw_valid_pct) begin
      if (hazard(aw_pend[0])) begin
        stalled_by_hazard++;
      end else begin
        cmd_t c = aw_pend.pop_front();
        c.issued = cycle;
        next.aw_valid = 1'b1;
        next.aw = '0;
        next.aw.id = SubIdBits'(c.id);
        next.aw.addr = AddrBits'(c.addr);
        next.aw.len = 8'(c.len);
        next.aw.size = 3'(c.size);
        next.aw.burst = c.burst;
        wr_out.push_back(c);
        w_q.push_back(c);
        wr_outstanding++;
      end
    end
    if (!next.ar_valid && ar_pend.size() > 0 && rd_outstanding < max_rd && cycle >= issue_at &&
        $urandom_range(
            99
        ) < ar_valid_pct) begin
      if (hazard(ar_pend[0])) begin
        stalled_by_hazard++;
      end else begin
        cmd_t c = ar_pend.pop_front();
        c.issued = cycle;
        next.ar_valid = 1'b1;
        next.ar = '0;
        next.ar.id = SubIdBits'(c.id);
        next.ar.addr = AddrBits'(c.addr);
        next.ar.len = 8'(c.len);
        next.ar.size = 3'(c.size);
        next.ar.burst = c.burst;
        rd_out.push_back(c);
        rd_outstanding++;
        if (rd_outstanding > max_rd_seen) max_rd_seen = rd_outstanding;
      end
    end
    if (!next.w_valid && w_q.size() > 0 && $urandom_range(99) < w_valid_pct) begin
      next.w_valid = 1'b1;
      next.w.data  = beat_data(w_q[0], w_q[0].beat);
      next.w.strb  = beat_strb(w_q[0], w_q[0].beat);
      next.w.last  = w_q[0].beat == w_q[0].len;
    end
    next.b_ready = $urandom_range(99) < b_ready_pct;
    next.r_ready = $urandom_range(99) < r_ready_pct;

    req_hs = req_q;
    req_q = next;
    rsp_q = rsp_i;
    req_o = next;
  endfunction

endclass
